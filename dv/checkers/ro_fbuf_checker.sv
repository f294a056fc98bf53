module ro_fbuf_checker
  import ro_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   write_valid,
    input addr_t                                  write_addr,
    input logic                                   write_stall,
    input count_t                                 free_count,
    input logic   [NUM_BANKS-1:0][BANK_DEPTH-1:0] free_map,
    input logic                                   pop_valid,
    input logic                                   pop_empty,
    input logic                                   pop_appended,
    input logic                                   need,
    input logic                                   read_ok,
    input logic                                   read_issue,
    input addr_t                                  read_addr,
    input logic                                   pkt_end_valid,
    input logic   [NUM_BANKS-1:0]                 bank_read,
    input logic   [NUM_BANKS-1:0]                 bank_write,
    input logic                                   flit_valid
);

  // shadow of the allocated addresses, kept apart from the design's bitmaps
  logic [BUF_FLITS-1:0] allocated_q;
  logic [NUM_BANKS-1:0] bank_has_free;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_free
    assign bank_has_free[bank] = |free_map[bank];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      if (read_issue) begin
        allocated_q[read_addr] <= 1'b0;
      end
      if (write_valid) begin
        allocated_q[write_addr] <= 1'b1;
      end
    end
  end

  // allocation and free
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !allocated_q[write_addr])
  else $error("address %0d allocated twice", write_addr);

  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> allocated_q[read_addr])
  else $error("address %0d freed but not allocated", read_addr);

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

  assert property (@(posedge clk) disable iff (!rst_n) (bank_read & bank_write) == '0)
  else $error("write and read in one bank");

  assert property (@(posedge clk) disable iff (!rst_n) pkt_end_valid |-> read_issue)
  else $error("packet end without a read");

  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> ##2 flit_valid)
  else $error("read not followed by a flit two cycles later");

  assert property (@(posedge clk) disable iff (!rst_n) !read_issue |-> ##2 !flit_valid)
  else $error("flit out without a read two cycles earlier");

endmodule

bind ro_fbuf ro_fbuf_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_valid  (ing_fbuf_write_valid_s1),
    .write_addr   (fbuf_ing_write_addr_s1),
    .write_stall  (fbuf_ing_write_stall_s1),
    .free_count   (fbuf_free_count),
    .free_map     (u_alloc.free_map_q),
    .pop_valid    (sched_fbuf_pop_valid_s2),
    .pop_empty    (u_pq.pop_empty),
    .pop_appended (u_pq.pop_appended),
    .need         (fbuf_sched_need_s2),
    .read_ok      (egr_fbuf_read_ok),
    .read_issue   (fbuf_egr_read_issue_s3),
    .read_addr    (read_addr_s3),
    .pkt_end_valid(fbuf_pkt_end_valid_s3),
    .bank_read    (bank_read_s3),
    .bank_write   (bank_write_s1),
    .flit_valid   (fbuf_egr_flit_valid_s5)
);
