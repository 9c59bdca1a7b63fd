// Simulation model of the ASAP7 platform macro fakeram7_256x32
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  localparam integer WIDTH = 32;
  localparam integer DEPTH = 256;

  reg     [WIDTH-1:0] mem  [0:DEPTH-1];
  integer             word;

  // Every enabled cycle reads, and a write returns the old word. A cycle
  // without the enable leaves the output unknown, so nothing may rely on it
  // holding its last read.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && !(^addr_in === 1'bx)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= {WIDTH{1'bx}};
      end
    end

    if (ce_in === 1'b1) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
