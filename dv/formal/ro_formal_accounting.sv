module ro_formal_accounting
  import ro_pkg::*;
(
    input logic   rst_n,
    input count_t free_count,
    input count_t queued_count,
    input count_t open_count,
    input count_t read_count,
    input logic   fatal_accounting
);

  localparam int SumW = COUNT_W + 2;

  logic [SumW-1:0] balance;

  assign balance = SumW'(free_count) + SumW'(queued_count) + SumW'(open_count) - SumW'(read_count);

  always_comb begin
    if (rst_n) begin
      assert (balance == SumW'(BUF_FLITS));
      assert (!fatal_accounting);
    end
  end

endmodule

bind ro_tm ro_formal_accounting u_formal_accounting (
    .rst_n           (rst_sync_n),
    .free_count      (fbuf_free_count),
    .queued_count    (u_guard.queued_total_q),
    .open_count      (ing_guard_open_count),
    .read_count      (fbuf_guard_read_count),
    .fatal_accounting(guard_csr_fatal_accounting)
);
