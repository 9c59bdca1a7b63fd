// Cosine and negated sine of a demodulator angle from a quarter-wave table.
// The table is sampled at the middle of each 1/256-turn step, so truncating
// the angle leaves no mean phase error.
module ous_acq_trig (
    acq_angle,
    acq_cos,
    acq_nsin
);

  input wire [7:0] acq_angle;
  output wire [7:0] acq_cos;
  output wire [7:0] acq_nsin;

  // K[f] = round(127 cos(pi (2f + 1) / 256))
  function [6:0] ous_acq_quarter;
    input [5:0] step;
    begin
      case (step)
        6'd0: ous_acq_quarter = 7'd127;
        6'd1: ous_acq_quarter = 7'd127;
        6'd2: ous_acq_quarter = 7'd127;
        6'd3: ous_acq_quarter = 7'd127;
        6'd4: ous_acq_quarter = 7'd126;
        6'd5: ous_acq_quarter = 7'd126;
        6'd6: ous_acq_quarter = 7'd125;
        6'd7: ous_acq_quarter = 7'd125;
        6'd8: ous_acq_quarter = 7'd124;
        6'd9: ous_acq_quarter = 7'd124;
        6'd10: ous_acq_quarter = 7'd123;
        6'd11: ous_acq_quarter = 7'd122;
        6'd12: ous_acq_quarter = 7'd121;
        6'd13: ous_acq_quarter = 7'd120;
        6'd14: ous_acq_quarter = 7'd119;
        6'd15: ous_acq_quarter = 7'd118;
        6'd16: ous_acq_quarter = 7'd117;
        6'd17: ous_acq_quarter = 7'd115;
        6'd18: ous_acq_quarter = 7'd114;
        6'd19: ous_acq_quarter = 7'd113;
        6'd20: ous_acq_quarter = 7'd111;
        6'd21: ous_acq_quarter = 7'd110;
        6'd22: ous_acq_quarter = 7'd108;
        6'd23: ous_acq_quarter = 7'd106;
        6'd24: ous_acq_quarter = 7'd105;
        6'd25: ous_acq_quarter = 7'd103;
        6'd26: ous_acq_quarter = 7'd101;
        6'd27: ous_acq_quarter = 7'd99;
        6'd28: ous_acq_quarter = 7'd97;
        6'd29: ous_acq_quarter = 7'd95;
        6'd30: ous_acq_quarter = 7'd93;
        6'd31: ous_acq_quarter = 7'd91;
        6'd32: ous_acq_quarter = 7'd89;
        6'd33: ous_acq_quarter = 7'd86;
        6'd34: ous_acq_quarter = 7'd84;
        6'd35: ous_acq_quarter = 7'd82;
        6'd36: ous_acq_quarter = 7'd79;
        6'd37: ous_acq_quarter = 7'd77;
        6'd38: ous_acq_quarter = 7'd74;
        6'd39: ous_acq_quarter = 7'd72;
        6'd40: ous_acq_quarter = 7'd69;
        6'd41: ous_acq_quarter = 7'd67;
        6'd42: ous_acq_quarter = 7'd64;
        6'd43: ous_acq_quarter = 7'd61;
        6'd44: ous_acq_quarter = 7'd58;
        6'd45: ous_acq_quarter = 7'd56;
        6'd46: ous_acq_quarter = 7'd53;
        6'd47: ous_acq_quarter = 7'd50;
        6'd48: ous_acq_quarter = 7'd47;
        6'd49: ous_acq_quarter = 7'd44;
        6'd50: ous_acq_quarter = 7'd41;
        6'd51: ous_acq_quarter = 7'd38;
        6'd52: ous_acq_quarter = 7'd35;
        6'd53: ous_acq_quarter = 7'd32;
        6'd54: ous_acq_quarter = 7'd29;
        6'd55: ous_acq_quarter = 7'd26;
        6'd56: ous_acq_quarter = 7'd23;
        6'd57: ous_acq_quarter = 7'd20;
        6'd58: ous_acq_quarter = 7'd17;
        6'd59: ous_acq_quarter = 7'd14;
        6'd60: ous_acq_quarter = 7'd11;
        6'd61: ous_acq_quarter = 7'd8;
        6'd62: ous_acq_quarter = 7'd5;
        6'd63: ous_acq_quarter = 7'd2;
        default: ous_acq_quarter = 7'd0;
      endcase
    end
  endfunction

  wire [1:0] acq_quadrant = acq_angle[7:6];
  wire [5:0] acq_step = acq_angle[5:0];
  wire [7:0] acq_near = {1'b0, ous_acq_quarter(acq_step)};
  wire [7:0] acq_far = {1'b0, ous_acq_quarter(~acq_step)};

  // Quadrant folding, cos and -sin
  reg  [7:0] acq_cos_sel;
  reg  [7:0] acq_nsin_sel;

  always @(*) begin
    case (acq_quadrant)
      2'd0: begin
        acq_cos_sel  = acq_near;
        acq_nsin_sel = -acq_far;
      end
      2'd1: begin
        acq_cos_sel  = -acq_far;
        acq_nsin_sel = -acq_near;
      end
      2'd2: begin
        acq_cos_sel  = -acq_near;
        acq_nsin_sel = acq_far;
      end
      default: begin
        acq_cos_sel  = acq_far;
        acq_nsin_sel = acq_near;
      end
    endcase
  end

  assign acq_cos  = acq_cos_sel;
  assign acq_nsin = acq_nsin_sel;

endmodule
