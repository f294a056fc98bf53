module ro_formal_env
  import ro_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             rst_sync_n,
    input logic                             xbar_valid,
    input xbar_flit_t                       xbar_flit,
    input logic                             xbar_ready,
    input logic                             link_valid,
    input logic       [CREDIT_RETURN_W-1:0] link_credit_return,
    input logic       [               15:0] paddr,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic       [               31:0] pwdata,
    input logic       [                3:0] pstrb,
    input logic       [                2:0] pprot,
    input logic                             pready
);

  localparam int InFlightW = LINK_CREDIT_W + 1;

  // the initial value marks the first cycle of every trace
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // the harness ties the payload to zero, so only these fields can change
  typedef struct packed {
    logic [NUM_WORDS-1:0] parity;
    logic head;
    logic tail;
    flow_t flow;
  } xbar_control_t;

  logic held_q;
  xbar_control_t held_control;
  xbar_control_t held_control_q;
  logic [InFlightW-1:0] in_flight_q;

  typedef struct packed {
    logic [15:0] paddr;
    logic pwrite;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic [2:0] pprot;
  } apb_request_t;

  logic apb_busy_q;
  logic apb_setup_q;
  apb_request_t apb_request;
  apb_request_t apb_request_q;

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

  // crossbar holds a presented flit until it is taken
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= xbar_valid && !xbar_ready;
    end
  end

  assign held_control = '{
          parity: xbar_flit.parity,
          head: xbar_flit.head,
          tail: xbar_flit.tail,
          flow : xbar_flit.flow
      };

  always_ff @(posedge clk) begin
    held_control_q <= held_control;
  end

  always_comb begin
    if (held_q) begin
      assume (xbar_valid);
      assume (held_control == held_control_q);
    end
  end

  // the partner returns only credits of flits it has received
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + InFlightW'(link_valid) - InFlightW'(link_credit_return);
    end
  end

  always_comb begin
    assume (InFlightW'(link_credit_return) <= in_flight_q);
  end

  // APB master: setup, then access held until pready
  assign apb_request = '{
          paddr: paddr,
          pwrite: pwrite,
          pwdata: pwdata,
          pstrb: pstrb,
          pprot: pprot
      };

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      apb_busy_q  <= 1'b0;
      apb_setup_q <= 1'b0;
    end else begin
      apb_busy_q  <= psel && !(penable && pready);
      apb_setup_q <= psel && !penable;
    end
  end

  always_ff @(posedge clk) begin
    apb_request_q <= apb_request;
  end

  always_comb begin
    if (penable) begin
      assume (psel);
    end
    if (apb_busy_q) begin
      assume (psel);
      assume (apb_request == apb_request_q);
    end
    if (apb_setup_q) begin
      assume (penable);
    end else if (!apb_busy_q) begin
      assume (!penable);
    end
  end

endmodule

bind ro_tm ro_formal_env u_formal_env (
    .clk               (clk),
    .rst_n             (rst_n),
    .rst_sync_n        (rst_sync_n),
    .xbar_valid        (xbar_valid),
    .xbar_flit         (xbar_flit),
    .xbar_ready        (xbar_ready),
    .link_valid        (link_valid),
    .link_credit_return(link_credit_return),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pprot             (pprot),
    .pready            (pready)
);
