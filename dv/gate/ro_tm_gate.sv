// the synthesized netlist, renamed ro_tm_netlist, under the name and ports of the RTL top
module ro_tm
  import ro_pkg::*;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       xbar_valid,
  input  xbar_flit_t                 xbar_flit,
  output logic                       xbar_ready,
  output logic [NUM_FLOWS-1:0]       xbar_xoff,
  output logic                       link_valid,
  output link_flit_t                 link_flit,
  input  logic [CREDIT_RETURN_W-1:0] link_credit_return,
  input  logic                       ack_valid,
  input  link_ack_t                  ack,
  input  logic [15:0]                paddr,
  input  logic                       psel,
  input  logic                       penable,
  input  logic                       pwrite,
  input  logic [31:0]                pwdata,
  input  logic [3:0]                 pstrb,
  input  logic [2:0]                 pprot,
  output logic [31:0]                prdata,
  output logic                       pready,
  output logic                       pslverr,
  output logic                       irq
);

  ro_tm_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .xbar_valid(xbar_valid),
      .xbar_flit(xbar_flit),
      .xbar_ready(xbar_ready),
      .xbar_xoff(xbar_xoff),
      .link_valid(link_valid),
      .link_flit(link_flit),
      .link_credit_return(link_credit_return),
      .ack_valid(ack_valid),
      .ack(ack),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // control outputs known at every clock edge from the release of reset on
  bit reset_seen;
  int unsigned known_cycles;

  always @(negedge rst_n) reset_seen <= 1'b1;

  always @(posedge clk) begin
    if (reset_seen && rst_n === 1'b1) begin
      if ($isunknown({xbar_ready, xbar_xoff, link_valid, pready, pslverr, irq}))
        $error("gate: control output unknown after reset: xbar_ready %b link_valid %b pready %b pslverr %b irq %b xbar_xoff %s",
               xbar_ready, link_valid, pready, pslverr, irq,
               $isunknown(xbar_xoff) ? "unknown" : "known");
      else known_cycles++;
    end
  end

  final $display("gate: control outputs known in %0d cycles after reset", known_cycles);

  // the testbench's fault hooks reach into RAMs that the netlist has flattened
  ro_gate_fbuf u_fbuf ();
  ro_gate_egress u_egress ();
  ro_gate_flowtab u_flowtab ();
  ro_gate_alist u_alist ();
  ro_gate_ebrr u_ebrr ();

  // the cover point counts that two tests read, never hit in the netlist
  ro_gate_cover u_cover ();

endmodule

module ro_gate_fbuf;
  for (genvar bank = 0; bank < 4; bank++) begin : g_bank
    ro_gate_ram u_ram ();
  end
endmodule

module ro_gate_ram;
  // the testbench's write watch reads the RAM ports, which stay idle here
  logic ce = 1'b0;
  logic we = 1'b0;
  logic [31:0] addr = '0;
  logic [ro_pkg::DATA_W-1:0] wdata = '0;

  task automatic flip_bit(input int unsigned index, input int unsigned bit_index);
    $error("gate: bit flips are not available in the netlist (bank word %0d, bit %0d)",
           index, bit_index);
  endtask
endmodule

module ro_gate_egress;
  ro_gate_ram u_replay_data ();
endmodule

module ro_gate_flowtab;
  ro_gate_ram u_credit_ram ();
  ro_gate_ram u_phi_ram ();
  ro_gate_ram u_phi_release_ram ();
  ro_gate_ram u_ec_ram ();
endmodule

module ro_gate_alist;
  task automatic damage_words(input int unsigned flow, input bit credit, input bit phi);
    $error("gate: the list places cannot be damaged in the netlist (flow %0d)", flow);
  endtask
endmodule

module ro_gate_cover;
  int release_postponed_hits;
  int ecc_end_far_hits;
endmodule

module ro_gate_ebrr;
  task automatic damage_service(input int unsigned flow);
    $error("gate: the service registers cannot be damaged in the netlist (flow %0d)", flow);
  endtask
endmodule
