module ro_formal_top
  import ro_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            xbar_valid,
    input logic      [      NUM_WORDS-1:0] xbar_parity,
    input logic                            xbar_head,
    input logic                            xbar_tail,
    input flow_t                           xbar_flow,
    input logic      [CREDIT_RETURN_W-1:0] link_credit_return,
    input logic                            ack_valid,
    input link_ack_t                       ack,
    input logic      [               15:0] paddr,
    input logic                            psel,
    input logic                            penable,
    input logic                            pwrite,
    input logic      [               31:0] pwdata,
    input logic      [                3:0] pstrb,
    input logic      [                2:0] pprot
);

  xbar_flit_t xbar_flit;

  // outputs stay open, so that synthesis for the proof drops the logic that no assertion reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic xbar_ready;
  logic [NUM_FLOWS-1:0] xbar_xoff;
  logic link_valid;
  link_flit_t link_flit;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  /* verilator lint_on UNUSEDSIGNAL */

  // payload held at zero, so a parity bit set to one is exactly a damaged word
  assign xbar_flit = '{
          data: '0,
          parity: xbar_parity,
          head: xbar_head,
          tail: xbar_tail,
          flow : xbar_flow
      };

  ro_tm u_tm (
      .clk               (clk),
      .rst_n             (rst_n),
      .xbar_valid        (xbar_valid),
      .xbar_flit         (xbar_flit),
      .xbar_ready        (xbar_ready),
      .xbar_xoff         (xbar_xoff),
      .link_valid        (link_valid),
      .link_flit         (link_flit),
      .link_credit_return(link_credit_return),
      .ack_valid         (ack_valid),
      .ack               (ack),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq)
  );

endmodule
