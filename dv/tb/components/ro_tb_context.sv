localparam int ErrorsShown = 40;

// cycle count, port sample and error count shared by the components
class tb_context;
  longint cycle;
  // cycles with rst_n high since it last rose
  int since_reset;
  int errors;
  bit verbose;
  tm_sample_t port;

  function void error(string message);
    errors++;
    if (errors <= ErrorsShown) $display("%0t cycle %0d ERROR %s", $time, cycle, message);
    if (errors == ErrorsShown) $display("further errors are counted only");
  endfunction
endclass
