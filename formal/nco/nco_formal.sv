// Coast invariant of the NCO step
//
// Only the beat flags and the step are named here. Every other input of
// ous_nco is left open and becomes a free input in the proof, so the
// harness runs unchanged on a version of the NCO with more ports.
module nco_formal (
    input logic       clk,
    input logic [7:0] lad_sf,
    input logic       lad_hold
);

  localparam int STEP_W = 24;
  localparam int SF_START = 0;
  localparam int SF_ZERR = 3;

  // Reset in the first cycle only
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  logic [STEP_W-1:0] itp_step;

  ous_nco dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .lad_sf  (lad_sf),
      .lad_hold(lad_hold),
      .itp_step(itp_step)
  );

  // A beat with hold that is not a start beat. A zone-error beat is no
  // start beat, so hold freezes the step on it too.
  logic coast;
  logic coast_q;
  logic ready_q;
  logic [STEP_W-1:0] step_q;

  assign coast = lad_hold && !(lad_sf[SF_START] && !lad_sf[SF_ZERR]);

  always_ff @(posedge clk) begin
    ready_q <= rst_n;
    coast_q <= coast;
    step_q  <= itp_step;
  end

  always_comb begin
    if (ready_q && rst_n && coast_q) assert (itp_step == step_q);
  end

endmodule
