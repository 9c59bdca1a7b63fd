// Output FIFO of the packer at four lanes and a depth of four beats
//
// The sector flags and samples are free, so the packer writes the FIFO in
// any pattern it can produce. The solver picks one write, and we check that
// it leaves as the beat with the same number in the read order, unchanged.
// Since the pick is free, that covers every beat.
module fifo_formal (
    input logic       clk,
    input logic [1:0] sm_slot_cnt,
    input logic [5:0] sm_slot_sample,
    input logic [2:0] sm_slot_bit,
    input logic [7:0] sm_sf,
    input logic       sm_sync_found,
    input logic       sm_sync_miss,
    input logic       sec_acq_fail,
    input logic       tready,
    input logic       pick
);

  localparam int LANES = 4;
  localparam int SAMPLE_W = 2;
  localparam int FIFO_AW = 2;
  localparam int DEPTH = 1 << FIFO_AW;
  localparam int DATA_W = LANES * SAMPLE_W;
  localparam int ZONE_W = 4;
  localparam int SIDE_W = 2 * LANES + ZONE_W + 2;
  localparam int TICKET_W = FIFO_AW + 2;

  // Reset in the first cycle only
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  logic axis_tvalid;
  logic [DATA_W-1:0] axis_tdata;

  ous_pck #(
      .LANES   (LANES),
      .SAMPLE_W(SAMPLE_W),
      .FIFO_AW (FIFO_AW),
      .PEND_W  (1)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .sm_slot_cnt   (sm_slot_cnt),
      .sm_slot_sample(sm_slot_sample),
      .sm_slot_bit   (sm_slot_bit),
      .sm_sf         (sm_sf),
      .sm_sync_found (sm_sync_found),
      .sm_sync_miss  (sm_sync_miss),
      .sec_acq_fail  (sec_acq_fail),
      .axis_tvalid   (axis_tvalid),
      .axis_tready   (tready),
      .axis_tdata    (axis_tdata)
  );

  // FIFO ports
  logic write;
  logic read;
  logic [FIFO_AW:0] count;
  logic [DATA_W+SIDE_W-1:0] in_beat;
  logic [DATA_W+SIDE_W-1:0] out_beat;

  assign write = dut.u_fifo.pck_wr_en;
  assign read = dut.u_fifo.pck_rd_valid && dut.u_fifo.pck_rd_ready;
  assign count = dut.u_fifo.pck_count;
  assign in_beat = {dut.u_fifo.pck_wr_data, dut.u_fifo.pck_wr_side};
  assign out_beat = {dut.u_fifo.pck_rd_data, dut.u_fifo.pck_rd_side};

  // Writes and reads numbered in order, and the picked beat
  logic [TICKET_W-1:0] written;
  logic [TICKET_W-1:0] taken;
  logic [TICKET_W-1:0] ticket;
  logic [DATA_W+SIDE_W-1:0] picked;
  logic armed;
  logic done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      taken <= '0;
      armed <= 1'b0;
      done <= 1'b0;
    end else begin
      if (write) written <= written + 1'b1;
      if (read) taken <= taken + 1'b1;
      if (write && pick && !armed && !done) begin
        armed  <= 1'b1;
        ticket <= written;
        picked <= in_beat;
      end
      if (read && armed && taken == ticket) begin
        armed <= 1'b0;
        done  <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // No overflow: the packer never writes a full FIFO
      assert (!(write && count == DEPTH));
      // No underflow: a beat is offered only when one is held
      assert (!(dut.u_fifo.pck_rd_valid && count == 0));
      // The count is writes less reads, and never past the depth
      assert (count == (FIFO_AW + 1)'(written - taken));
      assert (count <= DEPTH);
      // Order: the picked beat leaves with its own number, unchanged
      if (read && armed && taken == ticket) assert (out_beat == picked);
    end
  end

endmodule
