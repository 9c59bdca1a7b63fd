// Sync-mark detector

`ifndef OUS_SM_MODEL_SVH
`define OUS_SM_MODEL_SVH

class ous_sm_model;
  // Captured registers
  bit [31:0] pattern;
  bit [31:0] sync_ctrl;
  bit [31:0] sync_window;

  bit [31:0] history;
  bit found;
  bit missed;

  // Events of the last beat
  bit ev_found;
  bit [OUS_BIDX_W-1:0] ev_bidx;
  bit [OUS_STAMP_W-1:0] ev_time;
  bit ev_miss;

  function new();
    reset();
  endfunction

  function void reset();
    pattern = '0;
    sync_ctrl = '0;
    sync_window = '0;
    history = '0;
    found = 0;
    missed = 0;
    ev_found = 0;
    ev_bidx = '0;
    ev_time = '0;
    ev_miss = 0;
  endfunction

  function void capture(bit [31:0] sync_pattern, bit [31:0] ctrl, bit [31:0] window);
    pattern = sync_pattern;
    sync_ctrl = ctrl;
    sync_window = window;
  endfunction

  function void process(ous_beat beat);
    longint first;
    longint last;
    longint count;
    longint tolerance;
    bit [OUS_BIDX_W-1:0] k;
    bit enabled;

    ev_found = 0;
    ev_miss  = 0;
    if (beat.is_capture()) begin
      history = '0;
      found   = 0;
      missed  = 0;
    end

    enabled = sync_ctrl[OUS_SYNC_EN];
    tolerance = ous_field(sync_ctrl, OUS_SYNC_TOL_LSB, OUS_SYNC_TOL_W);
    first = ous_field(sync_window, 0, 16);
    last = first + ous_field(sync_window, 16, 16);

    // Bauds of the beat against the window [first, last), on the wrapped baud index
    for (int j = 0; j < int'(beat.slot_cnt); j++) begin
      history = {history[30:0], beat.slot_bit[j]};
      k = OUS_BIDX_W'(beat.bidx + j);
      if (enabled && !found && !missed && longint'(k) >= first && longint'(k) < last &&
          $countones(history ^ pattern) <= tolerance) begin
        found = 1;
        ev_found = 1;
        ev_bidx = k;
        ev_time = OUS_STAMP_W'(((beat.sidx + beat.slot_lane[j]) % (1 << OUS_SIDX_W)) * 64 +
                               beat.slot_mu[j]);
      end
    end

    // Window closed without a mark
    count = longint'(beat.bidx[OUS_BIDX_W-1:0]) + longint'(beat.slot_cnt);
    if (beat.is_active() && enabled && !found && !missed && count >= last) begin
      missed  = 1;
      ev_miss = 1;
    end

    // Verdict on the end beat; a zone-error sector has none
    if (beat.is_end() && !beat.is_zone_err()) begin
      if (enabled && !found && !missed) begin
        missed  = 1;
        ev_miss = 1;
      end
      beat.sync_found = found;
      beat.sync_miss  = missed;
    end
  endfunction
endclass

`endif
