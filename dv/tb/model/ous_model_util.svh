// Bit-true arithmetic helpers of the datapath model

`ifndef OUS_MODEL_UTIL_SVH
`define OUS_MODEL_UTIL_SVH

// NCO limits of the datapath specification. The model keeps its own copy
// rather than the design's include file, so that a wrong localparam there
// shows up as a mismatch.
localparam longint NCO_STEP_MIN = 64'h4A4925;
localparam longint NCO_STEP_MAX = 64'hF00000;
localparam int NCO_ADJUST_W = 20;

// Signed clamp to n bits
function automatic longint ous_sat(longint x, int n);
  longint hi;
  longint lo;
  hi = (longint'(1) <<< (n - 1)) - 1;
  lo = -(longint'(1) <<< (n - 1));
  if (x > hi) return hi;
  if (x < lo) return lo;
  return x;
endfunction

// Unsigned clamp to n bits
function automatic longint ous_usat(longint x, int n);
  longint hi;
  hi = (longint'(1) <<< n) - 1;
  if (x > hi) return hi;
  if (x < 0) return 0;
  return x;
endfunction

// Round half up, dropping k bits
function automatic longint ous_round(longint x, int k);
  return (x + (longint'(1) <<< (k - 1))) >>> k;
endfunction

// Sign extension of the low n bits
function automatic longint ous_sext(longint x, int n);
  longint m;
  m = (longint'(1) <<< n) - 1;
  x = x & m;
  if (x >= (longint'(1) <<< (n - 1))) x = x - (longint'(1) <<< n);
  return x;
endfunction

// Unsigned field of a word
function automatic longint ous_field(bit [31:0] word, int lsb, int width);
  return (longint'(word) >> lsb) & ((longint'(1) <<< width) - 1);
endfunction

function automatic longint ous_abs(longint x);
  return (x < 0) ? -x : x;
endfunction

`endif
