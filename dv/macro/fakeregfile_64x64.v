// Simulation model of the ASAP7 platform macro fakeregfile_64x64
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam integer WIDTH = 64;
  localparam integer DEPTH = 64;

  reg     [WIDTH-1:0] mem  [0:DEPTH-1];
  integer             word;

  // Write port, a mask bit of one writes its bit. An unknown enable or
  // address loses the whole array, as we can't tell which word was hit.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !(^waddr_in === 1'bx)) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= {WIDTH{1'bx}};
      end
    end
  end

  // Read port, registered. Both ports sit on one clock in this design, and
  // the views give no order between them, so a read of the word being
  // written returns unknown in its written bits.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(^raddr_in === 1'bx)) begin
      if (wclk === 1'b1 && wen_in !== 1'b0 && (waddr_in === raddr_in || ^waddr_in === 1'bx)) begin
        rdata_out <= mem[raddr_in] ^ (wmask_in & {WIDTH{1'bx}});
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
