// Reset synchronizer. Both stages sample rst_n on the rising edge of clk, on
// its fall as on its rise, so the synchronized reset falls and rises just
// after the second rising edge after rst_n does, and never between edges.
module ous_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  // The two stages are the reset of the block, so they have no reset of their own
  reg rst_meta;
  reg rst_hold;

  always @(posedge clk) begin
    rst_meta <= rst_n;
    rst_hold <= rst_meta;
  end

  assign rst_sync_n = rst_hold;

endmodule
