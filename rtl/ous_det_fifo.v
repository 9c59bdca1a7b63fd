// Synchronous FIFO of the detector, for the order FIFO and the output FIFO.
// The words sit in a one-read one-write RAM whose read register is the head.
// We read the head address every cycle and step it in the cycle of a pop, so
// the next word shows one cycle later, and a write to the address being read
// goes through a bypass register, so a word written into an empty FIFO is
// valid in the next cycle. A write into a full FIFO is not allowed.
module ous_det_fifo #(
    parameter integer WIDTH  = 36,
    parameter integer ADDR_W = 5
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             fifo_wr_en,
    input  wire [WIDTH-1:0] fifo_wr_data,
    output wire [ ADDR_W:0] fifo_count,
    output wire             fifo_rd_valid,
    input  wire             fifo_rd_ready,
    output wire [WIDTH-1:0] fifo_rd_data
);

  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer UNIT = 1;
  localparam [ADDR_W-1:0] PTR_ONE = UNIT[ADDR_W-1:0];
  localparam [ADDR_W:0] COUNT_ONE = UNIT[ADDR_W:0];

  reg  [  ADDR_W:0] fifo_count_q;
  reg  [ADDR_W-1:0] fifo_wr_ptr_q;
  reg  [ADDR_W-1:0] fifo_rd_ptr_q;
  reg               fifo_valid_q;
  reg               fifo_bypass_q;
  reg  [ WIDTH-1:0] fifo_bypass_data_q;

  wire              fifo_pop;
  wire [ADDR_W-1:0] fifo_rd_addr;
  wire              fifo_bypass_hit;
  reg  [  ADDR_W:0] fifo_count_next;
  wire [ WIDTH-1:0] fifo_ram_data;

  assign fifo_pop = fifo_valid_q && fifo_rd_ready;
  assign fifo_rd_addr = fifo_pop ? fifo_rd_ptr_q + PTR_ONE : fifo_rd_ptr_q;
  assign fifo_bypass_hit = fifo_wr_en && (fifo_wr_ptr_q == fifo_rd_addr);

  always @(*) begin
    fifo_count_next = fifo_count_q;
    if (fifo_wr_en && !fifo_pop) begin
      fifo_count_next = fifo_count_q + COUNT_ONE;
    end else if (!fifo_wr_en && fifo_pop) begin
      fifo_count_next = fifo_count_q - COUNT_ONE;
    end
  end

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q  <= {(ADDR_W + 1) {1'b0}};
      fifo_wr_ptr_q <= {ADDR_W{1'b0}};
      fifo_rd_ptr_q <= {ADDR_W{1'b0}};
      fifo_valid_q  <= 1'b0;
      fifo_bypass_q <= 1'b0;
    end else begin
      fifo_count_q  <= fifo_count_next;
      fifo_valid_q  <= (fifo_count_next != {(ADDR_W + 1) {1'b0}});
      fifo_bypass_q <= fifo_bypass_hit;
      if (fifo_wr_en) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + PTR_ONE;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + PTR_ONE;
      end
    end
  end

  // Bypass of a write to the head
  always @(posedge clk) begin
    if (fifo_bypass_hit) begin
      fifo_bypass_data_q <= fifo_wr_data;
    end
  end

  ous_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (fifo_wr_en),
      .wr_addr(fifo_wr_ptr_q),
      .wr_data(fifo_wr_data),
      .rd_en  (1'b1),
      .rd_addr(fifo_rd_addr),
      .rd_data(fifo_ram_data)
  );

  assign fifo_count = fifo_count_q;
  assign fifo_rd_valid = fifo_valid_q;
  assign fifo_rd_data = fifo_bypass_q ? fifo_bypass_data_q : fifo_ram_data;

endmodule
