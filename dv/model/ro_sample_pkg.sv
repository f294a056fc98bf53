package ro_sample_pkg;
  import ro_pkg::*;

  // top-level ports as seen at one rising clock edge
  typedef struct packed {
    logic rst_n;
    logic xbar_valid;
    xbar_flit_t xbar_flit;
    logic xbar_ready;
    logic [NUM_FLOWS-1:0] xbar_xoff;
    logic link_valid;
    link_flit_t link_flit;
    logic [CREDIT_RETURN_W-1:0] link_credit_return;
    logic ack_valid;
    link_ack_t ack;
    logic apb_done;
    logic apb_write;
    logic [15:0] apb_addr;
    logic [31:0] apb_wdata;
    logic [31:0] apb_rdata;
    logic apb_slverr;
    logic irq;
    logic [3:0] apb_strb;
  } tm_sample_t;

endpackage
