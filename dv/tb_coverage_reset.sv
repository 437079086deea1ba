// Clears the coverage counters when the first reset of a bench has ended
module tb_coverage_reset (
    input logic clk_i,
    input logic rst_ni
);

  bit counting = 1'b0;

  // A rise of rst_ni at time 0 comes from its random initial value, not
  // from the end of a reset, so we wait for the first rise after it. The
  // clear waits for the next rising clock edge, because Verilator counts
  // the cover properties of the release edge after the process woken by
  // the release has run.
  initial begin
    do @(posedge rst_ni); while ($time == 0);
    counting = 1'b1;
    @(posedge clk_i);
`ifdef MVU_COVERAGE
    $c("vlSymsp->_vm_contextp__->coveragep()->zero();");
`endif
  end

  // Both points are hit at every clock edge up to the release and at no
  // later one, so dv/coverage.py fails a run whose data holds a count of
  // either
  before_reset_end: cover property (@(posedge clk_i) !counting);

  covergroup reset_cover @(posedge clk_i);
    coverpoint counting {bins before_reset_end = {1'b0};}
  endgroup

  reset_cover reset_bins = new();

endmodule
