`timescale 1ns / 1ps

// the APB driver and its protocol monitor
module ro_tb_apb
  import ro_tb_pkg::*;
  import ro_tb_env_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic [15:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);
  localparam int ApbWaitLimit = 16;

  tb_context ctx;
  logic [3:0] write_strobe;
  int access_cycles;
  longint done_cycle;

  // pwdata and pstrb of the next reads, one entry for each setup and access cycle
  logic [31:0] read_wdata_plan[$];
  logic [3:0] read_strobe_plan[$];

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    write_strobe = FullStrobe;
  end

  // A read carries no write data, so a test may move pwdata and pstrb in any of its cycles. The
  // planned values replace the drawn ones, which keeps the random stream of every other test.
  function automatic void drive_read_plan();
    if (read_wdata_plan.size() != 0) pwdata = read_wdata_plan.pop_front();
    if (read_strobe_plan.size() != 0) pstrb = read_strobe_plan.pop_front();
  endfunction

  // drives after the edge, because two nonblocking writes of psel in one step were seen to lose
  // the later one
  task automatic access(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit slverr);
    int waits = 0;
    #(EdgeSkew);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? wdata : $urandom;
    pstrb = 4'($urandom);
    if (write) pstrb = write_strobe;
    pprot = 3'($urandom);
    if (!write) drive_read_plan();
    @(posedge clk);
    #(EdgeSkew);
    penable = 1'b1;
    if (!write) drive_read_plan();
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      if (++waits > ApbWaitLimit) begin
        ctx.error($sformatf("no pready for the access to %04h", address));
        break;
      end
      @(posedge clk);
      #(EdgeSkew);
      if (!write) drive_read_plan();
    end
    rdata  = prdata;
    slverr = pslverr;
    if (ctx.verbose)
      $display(
          "%0d apb %s %04h %08h%s",
          ctx.cycle,
          write ? "write" : "read",
          address,
          write ? wdata : rdata,
          slverr ? " pslverr" : ""
      );
    @(posedge clk);
    #(EdgeSkew);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  function automatic void monitor();
    if (!rst_n || !psel) begin
      access_cycles = 0;
      return;
    end
    if (!penable) begin
      access_cycles = 0;
      return;
    end
    access_cycles++;
    if (pready === 1'b1) begin
      if (access_cycles != 2)
        ctx.error($sformatf(
                  "pready after %0d access cycles, one wait state expected", access_cycles));
      access_cycles = 0;
    end
  endfunction

  // the cycle of a completed access, seen after the falling edge
  function automatic void note_done();
    if (psel && penable && pready) done_cycle = ctx.cycle;
  endfunction

endmodule
