// One-read one-write RAM wrapper with a one-cycle read.
// Arrays of flops by default. Under OUS_MACROS a 64 x 64 array is the
// platform's fakeregfile_64x64. That macro has no simulation model, so
// simulation keeps the behavioural array whatever the define.
module ous_ram_1r1w #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam integer MACRO_WIDTH = 64;
  localparam integer MACRO_DEPTH = 64;

  localparam [0:0] MACRO_FIT = (WIDTH == MACRO_WIDTH) && (DEPTH == MACRO_DEPTH);

`ifdef OUS_MACROS
`ifdef SYNTHESIS
  localparam [0:0] MACROS_ON = 1'b1;
`else
  localparam [0:0] MACROS_ON = 1'b0;
`endif
`else
  localparam [0:0] MACROS_ON = 1'b0;
`endif

  localparam [0:0] USE_MACRO = MACRO_FIT && MACROS_ON;

  generate
    if (USE_MACRO) begin : g_macro
      fakeregfile_64x64 u_regfile (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({WIDTH{1'b1}})
      );
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // A read of the word being written returns the old word
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
