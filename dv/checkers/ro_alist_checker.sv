module ro_alist_checker
  import ro_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  activate_valid,
    input flow_t                 activate_flow,
    input list_t                 activate_list,
    input logic                  requeue_valid,
    input flow_t                 requeue_flow,
    input list_t                 requeue_list,
    input logic                  dequeue_valid,
    input list_t                 dequeue_list,
    input flow_t                 dequeue_flow,
    input logic  [NUM_LISTS-1:0] occupied,
    input logic  [NUM_LISTS-1:0] dequeue_hit,
    input logic  [NUM_LISTS-1:0] second_valid,
    input logic  [NUM_LISTS-1:0] third_valid,
    input flow_t                 head          [NUM_LISTS],
    input flow_t                 second        [NUM_LISTS],
    input flow_t                 third         [NUM_LISTS]
);

  // reference FIFO per list, arrival entry ahead of the re-enqueue
  int unsigned shadow[NUM_LISTS][$];
  logic [NUM_LISTS-1:0] shadow_occupied;
  logic expected_valid;
  flow_t expected_flow;
  logic [NUM_LISTS-1:0] place_error;

  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      shadow_occupied[list] = shadow[list].size() != 0;
    end
  end

  // the first three entries are the list's registered places
  always_comb begin
    for (int list = 0; list < NUM_LISTS; list++) begin
      place_error[list] = second_valid[list] != (shadow[list].size() >= 2) ||
          third_valid[list] != (shadow[list].size() >= 3) ||
          (shadow[list].size() >= 1 && head[list] != flow_t'(shadow[list][0])) ||
          (shadow[list].size() >= 2 && second[list] != flow_t'(shadow[list][1])) ||
          (shadow[list].size() >= 3 && third[list] != flow_t'(shadow[list][2]));
    end
  end

  always_comb begin
    expected_valid = 1'b0;
    expected_flow  = '0;
    if (dequeue_valid) begin
      if (shadow[dequeue_list].size() != 0) begin
        expected_valid = 1'b1;
        expected_flow  = flow_t'(shadow[dequeue_list][0]);
      end else if (activate_valid && activate_list == dequeue_list) begin
        expected_valid = 1'b1;
        expected_flow  = activate_flow;
      end else if (requeue_valid && requeue_list == dequeue_list) begin
        expected_valid = 1'b1;
        expected_flow  = requeue_flow;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int list = 0; list < NUM_LISTS; list++) begin
        shadow[list].delete();
      end
    end else begin
      if (activate_valid) begin
        shadow[activate_list].push_back(int'(activate_flow));
      end
      if (requeue_valid) begin
        shadow[requeue_list].push_back(int'(requeue_flow));
      end
      if (dequeue_valid && shadow[dequeue_list].size() != 0) begin
        void'(shadow[dequeue_list].pop_front());
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_occupancy :
  assert property (occupied == shadow_occupied);
  a_dequeue_non_empty :
  assert property (dequeue_valid |-> expected_valid);
  a_dequeue_order :
  assert property (dequeue_valid |-> dequeue_flow == expected_flow);
  // the list found from the early candidates and the requeue is the scheduler's list
  a_places :
  assert property (place_error == '0);
  a_dequeue_list :
  assert property (dequeue_hit == (dequeue_valid ? NUM_LISTS'(1) << dequeue_list : '0));

endmodule

bind ro_alist ro_alist_checker u_alist_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .activate_valid(ebrr_alist_activate_valid_s2),
    .activate_flow (ebrr_alist_activate_flow_s2),
    .activate_list (ebrr_alist_activate_list_s2),
    .requeue_valid (ebrr_alist_requeue_valid_s2),
    .requeue_flow  (ebrr_alist_requeue_flow_s2),
    .requeue_list  (ebrr_alist_requeue_list_s2),
    .dequeue_valid (ebrr_alist_dequeue_valid_s2),
    .dequeue_list  (ebrr_alist_dequeue_list_s2),
    .dequeue_flow  (alist_ebrr_dequeue_flow_s2),
    .occupied      (alist_ebrr_occupied),
    .dequeue_hit   (dequeue_hit_s2),
    .second_valid  (second_valid_q),
    .third_valid   (third_valid_q),
    .head          (head_q),
    .second        (second_q),
    .third         (third_q)
);
