// Stream FIFO of the packer. Every beat is kept in the RAM from its write to
// its transfer, and the RAM's read register is the head of the stream. We read
// the head again every cycle and move the read address on in the cycle of a
// transfer, so the next beat is on the port one cycle later. A beat written
// to the address being read is caught by a bypass register, which lets a beat
// written into an empty FIFO show on TVALID in the next cycle.
module ous_pck_fifo #(
    parameter integer DATA_W = 64,
    parameter integer SIDE_W = 18,
    parameter integer ADDR_W = 6
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              pck_wr_en,
    input  wire [DATA_W-1:0] pck_wr_data,
    input  wire [SIDE_W-1:0] pck_wr_side,
    output wire [  ADDR_W:0] pck_count,
    output wire              pck_rd_valid,
    input  wire              pck_rd_ready,
    output wire [DATA_W-1:0] pck_rd_data,
    output wire [SIDE_W-1:0] pck_rd_side
);

  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer UNIT = 1;
  localparam [ADDR_W-1:0] PTR_ONE = UNIT[ADDR_W-1:0];
  localparam [ADDR_W:0] COUNT_ONE = UNIT[ADDR_W:0];

  reg  [  ADDR_W:0] pck_count_q;
  reg  [ADDR_W-1:0] pck_wr_ptr_q;
  reg  [ADDR_W-1:0] pck_rd_ptr_q;
  reg               pck_valid_q;
  reg               pck_bypass_q;
  reg  [DATA_W-1:0] pck_bypass_data_q;
  reg  [SIDE_W-1:0] pck_bypass_side_q;

  wire              pck_pop;
  wire [ADDR_W-1:0] pck_rd_addr;
  wire              pck_bypass_hit;
  reg  [  ADDR_W:0] pck_count_next;
  wire [DATA_W-1:0] pck_ram_data;
  wire [SIDE_W-1:0] pck_ram_side;

  assign pck_pop = pck_valid_q && pck_rd_ready;
  assign pck_rd_addr = pck_pop ? pck_rd_ptr_q + PTR_ONE : pck_rd_ptr_q;
  assign pck_bypass_hit = pck_wr_en && (pck_wr_ptr_q == pck_rd_addr);

  always @(*) begin
    pck_count_next = pck_count_q;
    if (pck_wr_en && !pck_pop) begin
      pck_count_next = pck_count_q + COUNT_ONE;
    end else if (!pck_wr_en && pck_pop) begin
      pck_count_next = pck_count_q - COUNT_ONE;
    end
  end

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pck_count_q  <= {(ADDR_W + 1) {1'b0}};
      pck_wr_ptr_q <= {ADDR_W{1'b0}};
      pck_rd_ptr_q <= {ADDR_W{1'b0}};
      pck_valid_q  <= 1'b0;
      pck_bypass_q <= 1'b0;
    end else begin
      pck_count_q  <= pck_count_next;
      pck_valid_q  <= (pck_count_next != {(ADDR_W + 1) {1'b0}});
      pck_bypass_q <= pck_bypass_hit;
      if (pck_wr_en) begin
        pck_wr_ptr_q <= pck_wr_ptr_q + PTR_ONE;
      end
      if (pck_pop) begin
        pck_rd_ptr_q <= pck_rd_ptr_q + PTR_ONE;
      end
    end
  end

  // Bypass of a write to the head
  always @(posedge clk) begin
    if (pck_bypass_hit) begin
      pck_bypass_data_q <= pck_wr_data;
      pck_bypass_side_q <= pck_wr_side;
    end
  end

  // Sample field, on the macro in a full-size build
  ous_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (pck_wr_en),
      .wr_addr(pck_wr_ptr_q),
      .wr_data(pck_wr_data),
      .rd_en  (1'b1),
      .rd_addr(pck_rd_addr),
      .rd_data(pck_ram_data)
  );

  // Tentative bits, keep, last and bad flag
  ous_ram_1r1w #(
      .WIDTH (SIDE_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_side_ram (
      .clk    (clk),
      .wr_en  (pck_wr_en),
      .wr_addr(pck_wr_ptr_q),
      .wr_data(pck_wr_side),
      .rd_en  (1'b1),
      .rd_addr(pck_rd_addr),
      .rd_data(pck_ram_side)
  );

  assign pck_count = pck_count_q;
  assign pck_rd_valid = pck_valid_q;
  assign pck_rd_data = pck_bypass_q ? pck_bypass_data_q : pck_ram_data;
  assign pck_rd_side = pck_bypass_q ? pck_bypass_side_q : pck_ram_side;

endmodule
