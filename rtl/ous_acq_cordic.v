// Vectoring CORDIC for the acquisition angles. The input is first scaled
// down by a power of two until both parts fit 18 bits, and turned into the
// right half-plane. Twelve iterations follow, two a stage, so the angle,
// the magnitude (with the CORDIC gain left in) and the scale leave seven
// cycles after the input. A token travels with the data.
module ous_acq_cordic #(
    parameter integer IN_W = 40
) (
    clk,
    rst_n,
    acq_in_valid,
    acq_in_x,
    acq_in_y,
    acq_out_valid,
    acq_out_angle,
    acq_out_mag,
    acq_out_shift
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off WIDTHEXPAND */
  `include "ous_defs.vh"
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CW = OUS_ACQ_CORDIC_W;
  localparam integer NW = OUS_ACQ_NORM_W;
  localparam integer AW = OUS_ACQ_ANGLE_W;
  localparam integer SHIFT_MAX = IN_W - NW;
  localparam integer SHIFT_W = 5;
  localparam integer STAGES = OUS_ACQ_ITER / 2;
  localparam [AW-1:0] HALF_TURN = 16'h8000;

  input wire clk;
  input wire rst_n;
  input wire acq_in_valid;
  input wire [IN_W-1:0] acq_in_x;
  input wire [IN_W-1:0] acq_in_y;
  output wire acq_out_valid;
  output wire [AW-1:0] acq_out_angle;
  output wire [CW-1:0] acq_out_mag;
  output wire [SHIFT_W-1:0] acq_out_shift;

  // atan(2^-i) in 2^-16 turn
  function [AW-1:0] ous_acq_atan;
    input integer i;
    begin
      case (i)
        0: ous_acq_atan = 16'd8192;
        1: ous_acq_atan = 16'd4836;
        2: ous_acq_atan = 16'd2555;
        3: ous_acq_atan = 16'd1297;
        4: ous_acq_atan = 16'd651;
        5: ous_acq_atan = 16'd326;
        6: ous_acq_atan = 16'd163;
        7: ous_acq_atan = 16'd81;
        8: ous_acq_atan = 16'd41;
        9: ous_acq_atan = 16'd20;
        10: ous_acq_atan = 16'd10;
        default: ous_acq_atan = 16'd5;
      endcase
    end
  endfunction

  // True when v fits in NW + s signed bits
  function fits;
    input [IN_W-1:0] v;
    input integer s;
    reg [IN_W-1:0] top_mask;
    begin
      top_mask = {IN_W{1'b1}} << (NW + s - 1);
      fits = ((v & top_mask) == top_mask) || ((v & top_mask) == {IN_W{1'b0}});
    end
  endfunction

  integer s;
  genvar stage;

  // Scale, the smallest shift at which both parts fit
  reg [SHIFT_W-1:0] acq_shift;
  always @(*) begin
    acq_shift = SHIFT_MAX[SHIFT_W-1:0];
    for (s = SHIFT_MAX - 1; s >= 0; s = s - 1) begin
      if (fits(acq_in_x, s) && fits(acq_in_y, s)) acq_shift = s[SHIFT_W-1:0];
    end
  end

  // After the shift both parts fit the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [IN_W-1:0] acq_x_wide = $signed(acq_in_x) >>> acq_shift;
  wire signed [IN_W-1:0] acq_y_wide = $signed(acq_in_y) >>> acq_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [CW-1:0] acq_x_norm = acq_x_wide[CW-1:0];
  wire signed [CW-1:0] acq_y_norm = acq_y_wide[CW-1:0];
  wire acq_left = acq_x_norm[CW-1];

  // Normalize and turn into the right half-plane
  reg acq_valid_s0;
  reg signed [CW-1:0] acq_x_s0;
  reg signed [CW-1:0] acq_y_s0;
  reg [AW-1:0] acq_z_s0;
  reg [SHIFT_W-1:0] acq_shift_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_valid_s0 <= 1'b0;
      acq_x_s0 <= {CW{1'b0}};
      acq_y_s0 <= {CW{1'b0}};
      acq_z_s0 <= {AW{1'b0}};
      acq_shift_s0 <= {SHIFT_W{1'b0}};
    end else begin
      acq_valid_s0 <= acq_in_valid;
      acq_x_s0 <= acq_left ? -acq_x_norm : acq_x_norm;
      acq_y_s0 <= acq_left ? -acq_y_norm : acq_y_norm;
      acq_z_s0 <= acq_left ? HALF_TURN : {AW{1'b0}};
      acq_shift_s0 <= acq_shift;
    end
  end

  // Iterations, two a stage
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire prev_valid;
      wire signed [CW-1:0] prev_x;
      wire signed [CW-1:0] prev_y;
      wire [AW-1:0] prev_z;
      wire [SHIFT_W-1:0] prev_shift;

      if (stage == 0) begin : g_first
        assign prev_valid = acq_valid_s0;
        assign prev_x = acq_x_s0;
        assign prev_y = acq_y_s0;
        assign prev_z = acq_z_s0;
        assign prev_shift = acq_shift_s0;
      end else begin : g_next
        assign prev_valid = g_stage[stage-1].valid;
        assign prev_x = g_stage[stage-1].x;
        assign prev_y = g_stage[stage-1].y;
        assign prev_z = g_stage[stage-1].z;
        assign prev_shift = g_stage[stage-1].shift;
      end

      // First iteration of the pair. Both directions of each iteration are
      // formed and the sign of y only picks the result, so it never waits in
      // front of an adder. Two dependent iterations share a cycle, which is
      // why the adds are prefix adders.
      wire up_a = ~prev_y[CW-1];
      wire signed [CW-1:0] y_shift_a = prev_y >>> (2 * stage);
      wire signed [CW-1:0] x_shift_a = prev_x >>> (2 * stage);
      wire [CW-1:0] x_a_up;
      wire [CW-1:0] x_a_down;
      wire [CW-1:0] y_a_up;
      wire [CW-1:0] y_a_down;

      ous_prefix_add #(
          .WIDTH(CW)
      ) u_x_a_up (
          .a       (prev_x),
          .b       (y_shift_a),
          .subtract(1'b0),
          .sum     (x_a_up),
          .carry   (),
          .sign    ()
      );

      ous_prefix_add #(
          .WIDTH(CW)
      ) u_x_a_down (
          .a       (prev_x),
          .b       (y_shift_a),
          .subtract(1'b1),
          .sum     (x_a_down),
          .carry   (),
          .sign    ()
      );

      ous_prefix_add #(
          .WIDTH(CW)
      ) u_y_a_up (
          .a       (prev_y),
          .b       (x_shift_a),
          .subtract(1'b1),
          .sum     (y_a_up),
          .carry   (),
          .sign    ()
      );

      ous_prefix_add #(
          .WIDTH(CW)
      ) u_y_a_down (
          .a       (prev_y),
          .b       (x_shift_a),
          .subtract(1'b0),
          .sum     (y_a_down),
          .carry   (),
          .sign    ()
      );

      wire signed [CW-1:0] x_a = up_a ? x_a_up : x_a_down;
      wire signed [CW-1:0] y_a = up_a ? y_a_up : y_a_down;

      // Second iteration
      wire up_b = ~y_a[CW-1];
      wire signed [CW-1:0] y_shift_b = y_a >>> (2 * stage + 1);
      wire signed [CW-1:0] x_shift_b = x_a >>> (2 * stage + 1);
      wire [CW-1:0] x_b_up;
      wire [CW-1:0] x_b_down;
      wire [CW-1:0] y_b_up;
      wire [CW-1:0] y_b_down;

      ous_prefix_add #(
          .WIDTH(CW)
      ) u_x_b_up (
          .a       (x_a),
          .b       (y_shift_b),
          .subtract(1'b0),
          .sum     (x_b_up),
          .carry   (),
          .sign    ()
      );

      ous_prefix_add #(
          .WIDTH(CW)
      ) u_x_b_down (
          .a       (x_a),
          .b       (y_shift_b),
          .subtract(1'b1),
          .sum     (x_b_down),
          .carry   (),
          .sign    ()
      );

      ous_prefix_add #(
          .WIDTH(CW)
      ) u_y_b_up (
          .a       (y_a),
          .b       (x_shift_b),
          .subtract(1'b1),
          .sum     (y_b_up),
          .carry   (),
          .sign    ()
      );

      ous_prefix_add #(
          .WIDTH(CW)
      ) u_y_b_down (
          .a       (y_a),
          .b       (x_shift_b),
          .subtract(1'b0),
          .sum     (y_b_down),
          .carry   (),
          .sign    ()
      );

      wire signed [CW-1:0] x_b = up_b ? x_b_up : x_b_down;
      wire signed [CW-1:0] y_b = up_b ? y_b_up : y_b_down;

      // Angle of the pair. Both steps are constants, so the four sums come
      // from prev_z at once and the late sign of y_a only selects one. A
      // shared add-subtract would put that sign in front of the adder.
      wire [AW-1:0] atan_a = ous_acq_atan(2 * stage);
      wire [AW-1:0] atan_b = ous_acq_atan(2 * stage + 1);
      wire [AW-1:0] z_up_up = prev_z + (atan_a + atan_b);
      wire [AW-1:0] z_up_down = prev_z + (atan_a - atan_b);
      wire [AW-1:0] z_down_up = prev_z - (atan_a - atan_b);
      wire [AW-1:0] z_down_down = prev_z - (atan_a + atan_b);
      wire [AW-1:0] z_then_up = up_a ? z_up_up : z_down_up;
      wire [AW-1:0] z_then_down = up_a ? z_up_down : z_down_down;
      wire [AW-1:0] z_b = up_b ? z_then_up : z_then_down;

      reg valid;
      reg signed [CW-1:0] x;
      // The last stage's y is left over
      /* verilator lint_off UNUSEDSIGNAL */
      reg signed [CW-1:0] y;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [AW-1:0] z;
      reg [SHIFT_W-1:0] shift;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid <= 1'b0;
          x <= {CW{1'b0}};
          y <= {CW{1'b0}};
          z <= {AW{1'b0}};
          shift <= {SHIFT_W{1'b0}};
        end else begin
          valid <= prev_valid;
          x <= x_b;
          y <= y_b;
          z <= z_b;
          shift <= prev_shift;
        end
      end
    end
  endgenerate

  assign acq_out_valid = g_stage[STAGES-1].valid;
  assign acq_out_angle = g_stage[STAGES-1].z;
  assign acq_out_mag   = g_stage[STAGES-1].x;
  assign acq_out_shift = g_stage[STAGES-1].shift;

endmodule
