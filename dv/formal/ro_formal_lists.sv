module ro_formal_lists
  import ro_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input flow_state_e                 state_stored_q     [NUM_FLOWS],
    input logic                        select_valid_q,
    input flow_t                       select_flow_q,
    input logic                        service_valid_q,
    input flow_t                       service_flow_q,
    input logic                        service_backlog_q,
    input logic        [NUM_FLOWS-1:0] held_backlog_q,
    input logic        [NUM_FLOWS-1:0] release_request_q,
    input round_t                      rc_q,
    input logic                        append_valid_s2,
    input flow_t                       append_flow_s2,
    input logic                        pop_valid_s2,
    input flow_t                       pop_flow_s2,
    input logic                        activate_valid_s2,
    input flow_t                       activate_flow_s2,
    input list_t                       activate_list_s2,
    input logic                        requeue_valid_s2,
    input flow_t                       requeue_flow_s2,
    input list_t                       requeue_list_s2,
    input logic                        dequeue_valid_s2,
    input list_t                       dequeue_list_s2,
    input flow_t                       dequeue_flow_s2,
    input logic        [NUM_LISTS-1:0] occupied_q,
    input flow_t                       head_q             [NUM_LISTS],
    input flow_t                       second_q           [NUM_LISTS],
    input flow_t                       third_q            [NUM_LISTS],
    input logic        [NUM_LISTS-1:0] second_valid_q,
    input logic        [NUM_LISTS-1:0] third_valid_q,
    input flow_t                       tail_q             [NUM_LISTS],
    input flow_t                       next_q             [NUM_FLOWS],
    input logic                        next_write0_valid_q,
    input flow_t                       next_write0_flow_q,
    input flow_t                       next_write0_data_q,
    input logic                        next_write1_valid_q,
    input flow_t                       next_write1_flow_q,
    input flow_t                       next_write1_data_q,
    input logic                        arrival_valid_s2,
    input flow_t                       arrival_flow_s2,
    input logic                        arrival_idle_q
);

  // architectural flow state: the selection's own write reaches the stored state a cycle late
  flow_state_e flow_state[NUM_FLOWS];

  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      flow_state[flow] = state_stored_q[flow];
    end
    if (select_valid_q) begin
      flow_state[select_flow_q] = FLOW_IN_SERVICE;
    end
  end

  localparam int ListCountW = FLOW_W + 1;

  typedef logic [ListCountW-1:0] list_count_t;

  // list contents in order, kept from the scheduler's list commands
  logic [NUM_FLOWS-1:0] member_q;
  logic [NUM_FLOWS-1:0] member_d;
  list_t member_list_q[NUM_FLOWS];
  list_t member_list_d[NUM_FLOWS];
  flow_t position_q[NUM_FLOWS];
  flow_t position_d[NUM_FLOWS];
  list_count_t length_q[NUM_LISTS];
  list_count_t length_d[NUM_LISTS];
  list_count_t joined_length_s2;
  flow_t joined_head_s2;
  logic joined_head_found_s2;

  // packets queued per flow between the scheduler and the buffer
  count_t packets_q[NUM_FLOWS];

  // round counter when each flow last joined a list
  round_t joined_round_q[NUM_FLOWS];
  round_t rounds_waited[NUM_FLOWS];
  list_t rounds_ahead[NUM_FLOWS];

  // next pointers with the writes still held in the list
  flow_t next_now[NUM_FLOWS];

  logic in_service[NUM_FLOWS];
  list_count_t members_in_list[NUM_LISTS];

  always_comb begin
    member_d = member_q;
    member_list_d = member_list_q;
    position_d = position_q;
    length_d = length_q;
    if (activate_valid_s2) begin
      member_d[activate_flow_s2] = 1'b1;
      member_list_d[activate_flow_s2] = activate_list_s2;
      position_d[activate_flow_s2] = flow_t'(length_d[activate_list_s2]);
      length_d[activate_list_s2] = length_d[activate_list_s2] + 1'b1;
    end
    if (requeue_valid_s2) begin
      member_d[requeue_flow_s2] = 1'b1;
      member_list_d[requeue_flow_s2] = requeue_list_s2;
      position_d[requeue_flow_s2] = flow_t'(length_d[requeue_list_s2]);
      length_d[requeue_list_s2] = length_d[requeue_list_s2] + 1'b1;
    end

    joined_length_s2 = length_d[dequeue_list_s2];
    joined_head_found_s2 = 1'b0;
    joined_head_s2 = '0;
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (member_d[flow] && member_list_d[flow] == dequeue_list_s2 && position_d[flow] == '0) begin
        joined_head_found_s2 = 1'b1;
        joined_head_s2 = flow_t'(flow);
      end
    end

    if (dequeue_valid_s2) begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        if (member_d[flow] && member_list_d[flow] == dequeue_list_s2) begin
          if (position_d[flow] == '0) begin
            member_d[flow] = 1'b0;
          end else begin
            position_d[flow] = position_d[flow] - 1'b1;
          end
        end
      end
      length_d[dequeue_list_s2] = length_d[dequeue_list_s2] - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        member_list_q[flow] <= '0;
        position_q[flow] <= '0;
        packets_q[flow] <= '0;
        joined_round_q[flow] <= '0;
      end
      for (int list = 0; list < NUM_LISTS; list++) begin
        length_q[list] <= '0;
      end
    end else begin
      member_q <= member_d;
      member_list_q <= member_list_d;
      position_q <= position_d;
      length_q <= length_d;
      if (activate_valid_s2) begin
        joined_round_q[activate_flow_s2] <= rc_q;
      end
      if (requeue_valid_s2) begin
        joined_round_q[requeue_flow_s2] <= rc_q;
      end
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        packets_q[flow] <= packets_q[flow] +
            count_t'(append_valid_s2 && append_flow_s2 == flow_t'(flow)) -
            count_t'(pop_valid_s2 && pop_flow_s2 == flow_t'(flow));
      end
    end
  end

  // the selected flow reads queued until its state write lands
  always_comb begin
    if (rst_n && select_valid_q) begin
      assert (state_stored_q[select_flow_q] == FLOW_QUEUED);
    end
  end

  // membership against flow state and backlog
  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      in_service[flow] = service_valid_q && service_flow_q == flow_t'(flow);
      if (rst_n && flow_state[flow] == FLOW_QUARANTINED) begin
        assert (!member_q[flow] && !in_service[flow]);
        assert (held_backlog_q[flow] == (packets_q[flow] != '0));
      end else if (rst_n) begin
        assert (!held_backlog_q[flow] && !release_request_q[flow]);
        assert (member_q[flow] == (packets_q[flow] != '0 && !in_service[flow]));
        assert (flow_state[flow] == (member_q[flow] ? FLOW_QUEUED :
                                  in_service[flow] ? FLOW_IN_SERVICE : FLOW_IDLE));
      end
    end
    if (rst_n && service_valid_q) begin
      assert (service_backlog_q == (packets_q[service_flow_q] != '0));
    end
  end

  // the linked lists hold exactly the members, in order
  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      next_now[flow] = next_q[flow];
      if (next_write1_valid_q && next_write1_flow_q == flow_t'(flow)) begin
        next_now[flow] = next_write1_data_q;
      end
      if (next_write0_valid_q && next_write0_flow_q == flow_t'(flow)) begin
        next_now[flow] = next_write0_data_q;
      end
    end
    for (int list = 0; list < NUM_LISTS; list++) begin
      members_in_list[list] = '0;
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        members_in_list[list] = members_in_list[list] +
            list_count_t'(member_q[flow] && member_list_q[flow] == list_t'(list));
      end
      if (rst_n) begin
        assert (members_in_list[list] == length_q[list]);
        assert (occupied_q[list] == (length_q[list] != '0));
        assert (second_valid_q[list] == (length_q[list] >= list_count_t'(2)));
        assert (third_valid_q[list] == (length_q[list] >= list_count_t'(3)));
      end
    end
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      if (rst_n && member_q[flow]) begin
        assert (list_count_t'(position_q[flow]) < length_q[member_list_q[flow]]);
        if (position_q[flow] == '0) begin
          assert (head_q[member_list_q[flow]] == flow_t'(flow));
        end
        if (list_count_t'(position_q[flow]) == list_count_t'(1)) begin
          assert (second_q[member_list_q[flow]] == flow_t'(flow));
        end
        if (list_count_t'(position_q[flow]) == list_count_t'(2)) begin
          assert (third_q[member_list_q[flow]] == flow_t'(flow));
        end
        if (list_count_t'(position_q[flow]) == length_q[member_list_q[flow]] - 1'b1) begin
          assert (tail_q[member_list_q[flow]] == flow_t'(flow));
        end
        for (int other = 0; other < NUM_FLOWS; other++) begin
          if (other != flow && member_q[other] && member_list_q[other] == member_list_q[flow]) begin
            assert (position_q[other] != position_q[flow]);
            if (position_q[other] == position_q[flow] + 1'b1) begin
              assert (next_now[flow] == flow_t'(other));
            end
          end
        end
      end
    end
  end

  // the state of the arriving flow, looked up in s1, is its stored state in s2
  always_comb begin
    if (rst_n && arrival_valid_s2) begin
      assert (arrival_idle_q == (state_stored_q[arrival_flow_s2] == FLOW_IDLE));
    end
  end

  // a queued flow is served before the round counter passes its list, which is within q rounds
  always_comb begin
    for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
      rounds_waited[flow] = rc_q - joined_round_q[flow];
      rounds_ahead[flow]  = member_list_q[flow] - rc_q[LIST_W-1:0];
`ifndef RO_FORMAL_NO_ROUNDS
      if (rst_n && member_q[flow]) begin
        assert (rounds_waited[flow] < round_t'(NUM_LISTS));
        assert (rounds_waited[flow] + round_t'(rounds_ahead[flow]) < round_t'(NUM_LISTS));
      end
`endif
    end
  end

  // a dequeue takes the first flow of a list that is not empty
  always_comb begin
    if (rst_n && dequeue_valid_s2) begin
      assert (joined_length_s2 != '0);
      assert (joined_head_found_s2 && joined_head_s2 == dequeue_flow_s2);
    end
  end

endmodule

`ifndef RO_FORMAL_TARGET
`define RO_FORMAL_TARGET ro_tm
`endif

bind `RO_FORMAL_TARGET ro_formal_lists u_formal_lists (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .state_stored_q     (u_ebrr.state_q),
    .select_valid_q     (u_ebrr.select_valid_q),
    .select_flow_q      (u_ebrr.select_flow_q),
    .service_valid_q    (u_ebrr.service_valid_q),
    .service_flow_q     (u_ebrr.service_flow_q),
    .service_backlog_q  (u_ebrr.service_backlog_q),
    .held_backlog_q     (u_ebrr.held_backlog_q),
    .release_request_q  (u_ebrr.release_request_q),
    .rc_q               (u_ebrr.rc_q),
    .append_valid_s2    (sched_fbuf_append_valid_s2),
    .append_flow_s2     (sched_fbuf_append_s2.flow),
    .pop_valid_s2       (sched_fbuf_pop_valid_s2),
    .pop_flow_s2        (sched_fbuf_pop_flow_s2),
    .activate_valid_s2  (ebrr_alist_activate_valid_s2),
    .activate_flow_s2   (ebrr_alist_activate_flow_s2),
    .activate_list_s2   (ebrr_alist_activate_list_s2),
    .requeue_valid_s2   (ebrr_alist_requeue_valid_s2),
    .requeue_flow_s2    (ebrr_alist_requeue_flow_s2),
    .requeue_list_s2    (ebrr_alist_requeue_list_s2),
    .dequeue_valid_s2   (ebrr_alist_dequeue_valid_s2),
    .dequeue_list_s2    (ebrr_alist_dequeue_list_s2),
    .dequeue_flow_s2    (alist_ebrr_dequeue_flow_s2),
    .occupied_q         (alist_ebrr_occupied),
    .head_q             (u_alist.head_q),
    .second_q           (u_alist.second_q),
    .third_q            (u_alist.third_q),
    .second_valid_q     (u_alist.second_valid_q),
    .third_valid_q      (u_alist.third_valid_q),
    .tail_q             (u_alist.tail_q),
    .next_q             (u_alist.g_next_bank[0].next_q),
    .next_write0_valid_q(u_alist.next_write0_valid_q),
    .next_write0_flow_q (u_alist.next_write0_flow_q),
    .next_write0_data_q (u_alist.next_write0_data_q),
    .next_write1_valid_q(u_alist.next_write1_valid_q),
    .next_write1_flow_q (u_alist.next_write1_flow_q),
    .next_write1_data_q (u_alist.next_write1_data_q),
    .arrival_valid_s2   (ing_sched_arrival_valid_s2),
    .arrival_flow_s2    (ing_sched_arrival_s2.flow),
    .arrival_idle_q     (u_ebrr.arrival_idle_q)
);
