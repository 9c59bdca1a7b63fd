// Look-ahead delay line of DEPTH beats in flops, flags in the top CTRL_W bits
module ous_lad #(
    parameter integer WIDTH  = 85,
    parameter integer DEPTH  = 20,
    parameter integer CTRL_W = 9
) (
    clk,
    rst_n,
    lad_in,
    lad_out
);

  localparam integer DATA_W = WIDTH - CTRL_W;

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] lad_in;
  output wire [WIDTH-1:0] lad_out;

  genvar stage;

  generate
    for (stage = 0; stage < DEPTH; stage = stage + 1) begin : g_stage
      wire [ WIDTH-1:0] prev;
      wire [ WIDTH-1:0] word;
      reg  [CTRL_W-1:0] ctrl;

      if (stage == 0) begin : g_first
        assign prev = lad_in;
      end else begin : g_next
        assign prev = g_stage[stage-1].word;
      end

      // Flags and hold are control state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctrl <= {CTRL_W{1'b0}};
        end else begin
          ctrl <= prev[WIDTH-1-:CTRL_W];
        end
      end

      if (DATA_W > 0) begin : g_data
        reg [DATA_W-1:0] data;

        always @(posedge clk) begin
          data <= prev[DATA_W-1:0];
        end

        assign word = {ctrl, data};
      end else begin : g_ctrl_only
        assign word = ctrl;
      end
    end
  endgenerate

  assign lad_out = g_stage[DEPTH-1].word;

endmodule
