module ro_formal_egress
  import ro_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input csr_cfg_t                        cfg,
    input logic                            read_issue_s3,
    input buf_flit_t                       flit_s5,
    input logic      [CREDIT_RETURN_W-1:0] link_credit_return,
    input logic                            ack_valid,
    input link_ack_t                       ack
);

  localparam int InFlightW = LINK_CREDIT_W + 1;

  // the initial value marks the first cycle of every trace
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic read_ok;
  logic read_valid_s4_q;
  logic flit_valid_s5_q;
  logic [InFlightW-1:0] in_flight_q;

  // outputs stay open, the checker reads them inside the egress
  /* verilator lint_off UNUSEDSIGNAL */
  logic link_valid;
  link_flit_t link_flit;
  logic err_valid;
  err_report_t err;
  logic fatal_link;
  tm_events_t events;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // reset in the first cycle only
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // buffer side: a read only with permission, its flit two cycles later with any contents
  always_comb begin
    if (read_issue_s3) begin
      assume (read_ok);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s4_q <= 1'b0;
      flit_valid_s5_q <= 1'b0;
    end else begin
      read_valid_s4_q <= read_issue_s3;
      flit_valid_s5_q <= read_valid_s4_q;
    end
  end

  // the partner returns only credits of flits it has received
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + InFlightW'(link_valid) - InFlightW'(link_credit_return);
    end
  end

  always_comb begin
    assume (InFlightW'(link_credit_return) <= in_flight_q);
  end

  ro_egress u_egress (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg                   (cfg),
      .egr_fbuf_read_ok      (read_ok),
      .fbuf_egr_read_issue_s3(read_issue_s3),
      .fbuf_egr_flit_valid_s5(flit_valid_s5_q),
      .fbuf_egr_flit_s5      (flit_s5),
      .link_valid            (link_valid),
      .link_flit             (link_flit),
      .link_credit_return    (link_credit_return),
      .ack_valid             (ack_valid),
      .ack                   (ack),
      .egr_guard_err_valid   (err_valid),
      .egr_guard_err         (err),
      .egr_csr_fatal_link    (fatal_link),
      .egr_events            (events)
  );

endmodule
