// Checker guard, high once DEPTH cycles have run since the reset
module ous_chk_settle #(
    parameter integer DEPTH = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic settled
);

  localparam integer COUNT_W = $clog2(DEPTH + 2);

  // A property that looks DEPTH cycles back waits until every cycle it looks
  // at was sampled after the reset. The DUT's history was cleared by the
  // reset, but $past still holds what came before it.
  logic [COUNT_W-1:0] cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles <= '0;
    else if (!settled) cycles <= cycles + 1'b1;
  end

  assign settled = cycles >= COUNT_W'(DEPTH);

endmodule
