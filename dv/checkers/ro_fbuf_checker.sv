module ro_fbuf_checker
  import ro_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        write_valid,
    input addr_t                                       write_addr,
    input logic                                        write_stall,
    input count_t                                      free_count,
    input logic        [NUM_BANKS-1:0][BANK_DEPTH-1:0] free_map,
    input logic                                        pop_valid,
    input logic                                        pop_empty,
    input logic                                        pop_appended,
    input logic                                        append_valid,
    input pq_append_t                                  append,
    input flow_t                                       pop_flow,
    input queue_head_t                                 pop_head,
    input grant_t                                      grant,
    input logic                                        pop_last,
    input logic                                        need,
    input logic                                        read_ok,
    input logic                                        read_issue,
    input logic                                        ram_read,
    input addr_t                                       read_addr,
    input logic                                        pkt_end_valid,
    input pkt_end_t                                    pkt_end,
    input logic                                        reader_active,
    input logic                                        reader_ready,
    input addr_t                                       reader_addr,
    input logic                                        drain_free_valid,
    input addr_t                                       drain_free_addr,
    input logic                                        rest_valid,
    input logic                                        drain_full,
    input logic                                        link_write,
    input addr_t                                       link_write_from,
    input logic                                        abort_valid,
    input logic                                        write_head,
    input logic        [NUM_BANKS-1:0]                 bank_read,
    input logic        [NUM_BANKS-1:0]                 bank_write,
    input logic                                        flit_valid,
    input logic        [  LIMIT_W-1:0]                 scrub_interval,
    input logic        [NUM_BANKS-1:0]                 scrub_bank_read,
    input logic        [NUM_BANKS-1:0]                 scrub_bank_write,
    input addr_t                                       scrub_addr,
    input logic                                        scrub_report_valid,
    input logic                                        read_err_valid
);

  // shadow of the allocated addresses, kept apart from the design's bitmaps
  logic [BUF_FLITS-1:0] allocated_q;
  logic [BUF_FLITS-1:0] draining_q;
  logic aborted_q;
  logic [NUM_BANKS-1:0] bank_has_free;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_free
    assign bank_has_free[bank] = |free_map[bank];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      if (ram_read) begin
        allocated_q[read_addr] <= 1'b0;
      end
      if (drain_free_valid) begin
        allocated_q[drain_free_addr] <= 1'b0;
      end
      if (write_valid) begin
        allocated_q[write_addr] <= 1'b1;
      end
    end
  end

  // addresses freed by the drain and not written since, and an abort waiting for the next head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= '0;
      aborted_q  <= 1'b0;
    end else begin
      if (drain_free_valid) begin
        draining_q[drain_free_addr] <= 1'b1;
      end
      if (write_valid) begin
        draining_q[write_addr] <= 1'b0;
        aborted_q <= 1'b0;
      end
      if (abort_valid && !(write_valid && write_head)) begin
        aborted_q <= 1'b1;
      end
    end
  end

  // Shadow of the packet queues. The lists hand the popped flow's queue state to the buffer, so
  // every pop is checked against this independent copy.
  typedef struct packed {
    addr_t head_addr;
    logic  single;
  } shadow_ref_t;

  shadow_ref_t shadow_queue[NUM_FLOWS][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int flow = 0; flow < NUM_FLOWS; flow ++) begin
        shadow_queue[flow].delete();
      end
    end else begin
      if (pop_valid) begin
        int queued;
        logic appended;
        shadow_ref_t front;
        queued = shadow_queue[pop_flow].size();
        appended = append_valid && append.flow == pop_flow;
        front = queued != 0 ? shadow_queue[pop_flow][0] : shadow_ref_t'{
            head_addr: append.head_addr,
            single: append.single
        };
        assert (pop_head.empty == (queued == 0) && pop_head.one == (queued == 1) &&
                pop_appended == appended)
        else
          $error(
              "pop of flow %0d with empty %b one %b appended %b, %0d queued, appended %b",
              pop_flow,
              pop_head.empty,
              pop_head.one,
              pop_appended,
              queued,
              appended
          );
        assert (queued != 0 || appended)
        else $error("pop of flow %0d with no packet", pop_flow);
        assert (grant.flow == pop_flow && grant.head_addr == front.head_addr &&
                grant.single == front.single)
        else
          $error(
              "grant of flow %0d at %0d, queue head %0d", pop_flow, grant.head_addr, front.head_addr
          );
        assert (pop_last == (queued + int'(appended) == 1))
        else
          $error(
              "pop of flow %0d with last %b, %0d packets",
              pop_flow,
              pop_last,
              queued + int'(appended)
          );
      end
      if (append_valid) begin
        shadow_queue[append.flow].push_back(shadow_ref_t
'{head_addr: append.head_addr, single: append.single});
      end
      if (pop_valid && shadow_queue[pop_flow].size() != 0) begin
        void'(shadow_queue[pop_flow].pop_front());
      end
    end
  end

  // allocation and free
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !allocated_q[write_addr])
  else $error("address %0d allocated twice", write_addr);

  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> allocated_q[read_addr])
  else $error("address %0d read and freed but not allocated", read_addr);

  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_free_valid |-> allocated_q[drain_free_addr])
  else $error("address %0d drained but not allocated", drain_free_addr);

  assert property (@(posedge clk) disable iff (!rst_n)
                   ram_read && drain_free_valid |-> read_addr != drain_free_addr)
  else $error("address %0d freed by the read and the drain at once", read_addr);

  // the drain never takes a flit that the read engine still has to read
  assert property (@(posedge clk) disable iff (!rst_n)
                   drain_free_valid && reader_active && reader_ready |->
                   drain_free_addr != reader_addr)
  else $error("drain frees address %0d ahead of the read engine", drain_free_addr);

  // nothing is linked to a drained packet once its drain runs, and an abort ends the packet
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_write |-> !draining_q[link_write_from] || write_head)
  else $error("flit linked behind address %0d while it was drained", link_write_from);

  assert property (@(posedge clk) disable iff (!rst_n) aborted_q && write_valid |-> write_head)
  else $error("body flit written after an abort");

  // one drain runs and at most one waits
  assert property (@(posedge clk) disable iff (!rst_n) rest_valid |-> !drain_full)
  else $error("ended packet with a drain already waiting");

  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> free_count != '0)
  else $error("write with no free entry");

  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !write_stall)
  else $error("write during a stall");

  // a write waits only for a read of the bank that holds every free entry
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_stall && free_count != '0 |-> read_issue &&
                   (bank_has_free & ~bank_read) == '0)
  else $error("write stalled with a free entry outside the bank read");

  assert property (@(posedge clk) disable iff (!rst_n) free_count == count_t'($countones(free_map)))
  else $error("free count %0d differs from the bitmaps", free_count);

  assert property (@(posedge clk) disable iff (!rst_n)
                   free_count == count_t'(BUF_FLITS - $countones(
      allocated_q
  )))
  else $error("free count %0d differs from the allocated addresses", free_count);

  // packet queue commands
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> need)
  else $error("pop without need");

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && pop_empty |-> pop_appended)
  else $error("pop of an empty queue");

  // reads
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> read_ok)
  else $error("read without permission");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_read))
  else $error("more than one read in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> read_issue)
  else $error("RAM read outside a read slot");

  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_write) == '0)
  else $error("write and read in one bank");

  assert property (@(posedge clk) disable iff (!rst_n)
                   pkt_end_valid |-> read_issue || pkt_end.ecc_error)
  else $error("packet end without a read");

  assert property (@(posedge clk) disable iff (!rst_n)
                   pkt_end_valid && pkt_end.ecc_error |-> !read_issue && pkt_end.len != '0)
  else $error("packet end of a double-bit error with a read or no flit");

  assert property (@(posedge clk) disable iff (!rst_n)
                   pkt_end_valid && pkt_end.added |-> read_issue && !ram_read)
  else $error("added flit with a RAM read");

  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> ##2 flit_valid)
  else $error("read not followed by a flit two cycles later");

  assert property (@(posedge clk) disable iff (!rst_n) !read_issue |-> ##2 !flit_valid)
  else $error("flit out without a read two cycles earlier");

  // scrub
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((scrub_bank_read | scrub_bank_write) & (bank_read | bank_write)) == '0)
  else $error("scrub access in a bank used by the read or the write");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(scrub_bank_read | scrub_bank_write))
  else $error("more than one scrub access in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (scrub_bank_read | scrub_bank_write) != '0 |-> allocated_q[scrub_addr])
  else $error("scrub access to free address %0d", scrub_addr);

  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_bank_read != '0 |-> scrub_interval != '0)
  else $error("scrub read while the scrub is off");

  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_report_valid && read_err_valid |=> scrub_report_valid)
  else $error("scrub report lost behind a read report");

endmodule

bind ro_fbuf ro_fbuf_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .write_valid       (ing_fbuf_write_valid_s1),
    .write_addr        (fbuf_ing_write_addr_s1),
    .write_stall       (fbuf_ing_write_stall_s1),
    .free_count        (fbuf_free_count),
    .free_map          (u_alloc.free_map_q),
    .pop_valid         (sched_fbuf_pop_valid_s2),
    .pop_empty         (u_pq.pop_empty),
    .pop_appended      (u_pq.pop_appended),
    .append_valid      (sched_fbuf_append_valid_s2),
    .append            (sched_fbuf_append_s2),
    .pop_flow          (sched_fbuf_pop_flow_s2),
    .pop_head          (alist_fbuf_dequeue_head_s2),
    .grant             (grant_s2),
    .pop_last          (fbuf_sched_pop_last_s2),
    .need              (fbuf_sched_need_s2),
    .read_ok           (egr_fbuf_read_ok),
    .read_issue        (fbuf_egr_read_issue_s3),
    .ram_read          (ram_read_s3),
    .read_addr         (read_addr_s3),
    .pkt_end_valid     (fbuf_pkt_end_valid_s3),
    .pkt_end           (fbuf_pkt_end_s3),
    .reader_active     (u_read.active_q),
    .reader_ready      (u_read.ready_q),
    .reader_addr       (u_read.current_addr_q),
    .drain_free_valid  (drain_free_valid),
    .drain_free_addr   (drain_free_addr),
    .rest_valid        (rest_valid),
    .drain_full        (drain_full),
    .link_write        (u_link.link_write),
    .link_write_from   (u_link.open_last_q),
    .abort_valid       (fbuf_ing_abort_valid),
    .write_head        (ing_fbuf_write_s1.head),
    .bank_read         (bank_read_s3),
    .bank_write        (bank_write_s1),
    .flit_valid        (fbuf_egr_flit_valid_s5),
    .scrub_interval    (cfg.scrub_interval),
    .scrub_bank_read   (bank_scrub_read),
    .scrub_bank_write  (bank_scrub_write),
    .scrub_addr        (scrub_addr_q),
    .scrub_report_valid(scrub_report_valid_q),
    .read_err_valid    (err_valid_s4 != '0)
);
