// Start in reset and quiet mode changes, assumed by the CSB and miss table harnesses.
module blsu_formal_mode (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic strict_i,
    input  logic quiet_i,    // unit empty and idle this cycle
    output logic started_o,
    output logic strict_o    // mode of the previous cycle
);

  logic started_q;
  logic strict_q;
  logic quiet_q;

  // The run starts in reset, which needs an initial value in this harness.
  initial started_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    strict_q  <= strict_i;
    quiet_q   <= quiet_i;
  end

  assign started_o = started_q;
  assign strict_o  = strict_q;

  a_start_in_reset :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  a_mode_change_quiet :
  assume property (@(posedge clk_i) !started_q || (strict_i == strict_q) || quiet_q);

endmodule
