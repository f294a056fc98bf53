`timescale 1ns / 1ps

// the class members are used by the testbench module, which the lint of this file does not follow
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */
package ro_tb_env_pkg;
  import ro_pkg::*;
  import ro_sample_pkg::*;
  import ro_tb_pkg::*;

  typedef class tb_xbar;
  typedef class tb_receiver;
  typedef class tb_scoreboard;

  // a stored tail is counted in xoff within 3 cycles, a sent one may be uncounted from its read
  localparam int CountLag = 3;
  localparam int HistoryDepth = (XOFF_LAG > CountLag) ? XOFF_LAG : CountLag;

`include "ro_tb_context.sv"
`include "ro_tb_xbar.sv"
`include "ro_tb_receiver.sv"
`include "ro_tb_scoreboard.sv"

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
