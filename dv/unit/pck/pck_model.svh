// Transaction model of the packer and its stream FIFO

typedef struct {
  logic [63:0] data;
  logic [8:0]  user;
  logic [7:0]  keep;
  logic        last;
  logic [3:0]  dest;
} pck_beat_t;

typedef struct {
  bit                  start;
  bit                  finish;
  bit                  active;
  bit                  zone_err;
  bit [3:0]            zone;
  int                  cnt;
  bit [7:0] sample[7];
  bit                  tbit[7];
  bit                  sync_found;
  bit                  sync_miss;
  bit                  acq_fail;
} pck_in_t;

class pck_model;

  localparam int Lanes = 8;
  localparam int FifoDepth = 64;
  localparam int PendMax = 255;

  // Packing, as of the input side
  bit [7:0] res_sample[$];
  bit res_bit[$];
  int bauds;

  // Beat or close handed to the write decision one cycle later
  bit item_start;
  bit item_due;
  bit item_close;
  pck_beat_t item_beat;
  int item_bauds;
  bit item_found;
  bit item_miss;
  bit item_acq_fail;
  bit item_zone_err;

  // Write decision state
  bit sector_drop;
  bit dropping;
  bit held_by_pending;
  int pend;
  bit [3:0] pend_zone[$];
  pck_beat_t fifo[$];

  // Registered event outputs expected in the current cycle
  bit exp_tlast_written;
  bit exp_overflow;
  bit exp_close_lost;
  bit exp_close_valid;
  bit [21:0] exp_close_info;

  // Scenario counters, so that every test can show what it reached
  int n_beats_written;
  int n_closes;
  int n_overflow;
  int n_lost;
  int n_pend_written;
  int n_drop_pending;
  int n_drop_dropping;
  int n_drop_after_pending;
  int n_zone_err;
  int n_bad;
  int n_pend_swap;
  int pend_peak;
  int fifo_peak;

  function new();
    reset();
    n_beats_written = 0;
    n_closes = 0;
    n_overflow = 0;
    n_lost = 0;
    n_pend_written = 0;
    n_drop_pending = 0;
    n_drop_dropping = 0;
    n_drop_after_pending = 0;
    n_zone_err = 0;
    n_bad = 0;
    n_pend_swap = 0;
    pend_peak = 0;
    fifo_peak = 0;
  endfunction

  function void reset();
    res_sample.delete();
    res_bit.delete();
    bauds = 0;
    item_start = 0;
    item_due = 0;
    item_close = 0;
    sector_drop = 0;
    dropping = 0;
    held_by_pending = 0;
    pend = 0;
    pend_zone.delete();
    fifo.delete();
    exp_tlast_written = 0;
    exp_overflow = 0;
    exp_close_lost = 0;
    exp_close_valid = 0;
    exp_close_info = '0;
  endfunction

  function bit out_valid();
    return fifo.size() != 0;
  endfunction

  function pck_beat_t out_beat();
    return fifo[0];
  endfunction

  // Advance by one cycle with the inputs and TREADY of that cycle
  function void step(pck_in_t in, bit tready);
    bit pop;
    bit full;
    bit hold;
    bit pend_write;
    bit defer;
    bit bad;
    bit lost;
    bit pend_add;
    bit write;
    bit [3:0] close_zone;
    pck_beat_t wbeat;

    pop = (fifo.size() != 0) && tready;
    full = (fifo.size() >= FifoDepth);
    pend_write = (pend > 0) && !full;
    write = 0;
    pend_add = 0;
    lost = 0;
    exp_tlast_written = 0;
    exp_overflow = 0;
    exp_close_lost = 0;
    exp_close_valid = 0;

    // A new sector starts with a clean drop state
    if (item_start) begin
      sector_drop = 0;
      dropping = 0;
      held_by_pending = 0;
    end
    hold = (pend > 0) || dropping;
    if (item_due && held_by_pending && pend == 0) n_drop_after_pending++;

    if (item_due) begin
      if (hold) begin
        sector_drop = 1;
        dropping = 1;
        if (pend > 0) begin
          n_drop_pending++;
          held_by_pending = 1;
        end else n_drop_dropping++;
      end else if (full) begin
        sector_drop = 1;
        dropping = 1;
        exp_overflow = 1;
        n_overflow++;
      end else begin
        write = 1;
        wbeat = item_beat;
        n_beats_written++;
      end
    end

    if (item_close) begin
      defer = hold || full;
      if (!hold && full) begin
        exp_overflow = 1;
        n_overflow++;
      end
      bad = sector_drop || defer || item_zone_err || item_miss || item_acq_fail;
      if (defer) begin
        if (pend == PendMax && pend_write) n_pend_swap++;
        if (pend - (pend_write ? 1 : 0) + 1 > PendMax) begin
          lost = 1;
          n_lost++;
        end else begin
          pend_add = 1;
        end
        close_zone = item_beat.dest;
      end else begin
        write = 1;
        wbeat = item_beat;
        wbeat.user[8] = bad;
        exp_tlast_written = 1;
      end
      exp_close_valid = 1;
      exp_close_info = '0;
      exp_close_info[15:0] = item_bauds[15:0];
      exp_close_info[16] = bad;
      exp_close_info[17] = item_found;
      exp_close_info[18] = item_miss;
      exp_close_info[19] = item_acq_fail;
      exp_close_info[20] = item_zone_err;
      exp_close_info[21] = sector_drop || defer;
      exp_close_lost = lost;
      n_closes++;
      if (item_zone_err) n_zone_err++;
      if (bad) n_bad++;
    end

    if (pend_write) begin
      write = 1;
      wbeat.data = '0;
      wbeat.user = 9'h100;
      wbeat.keep = '0;
      wbeat.last = 1;
      wbeat.dest = pend_zone.pop_front();
      exp_tlast_written = 1;
      n_pend_written++;
    end
    if (pend_add) pend_zone.push_back(close_zone);

    pend = pend - (pend_write ? 1 : 0) + (pend_add ? 1 : 0);
    if (pend > pend_peak) pend_peak = pend;

    if (pop) void'(fifo.pop_front());
    if (write) fifo.push_back(wbeat);
    if (fifo.size() > fifo_peak) fifo_peak = fifo.size();

    pack(in);
  endfunction

  // Samples are taken on active beats only, one at a time, and a beat is
  // due as soon as the residue holds eight
  function void pack(pck_in_t in);
    item_start = in.start;
    item_due   = 0;
    item_close = 0;
    if (in.start) bauds = 0;
    if (in.active) begin
      for (int j = 0; j < in.cnt; j++) begin
        res_sample.push_back(in.sample[j]);
        res_bit.push_back(in.tbit[j]);
        bauds = (bauds + 1) & 16'hffff;
        if (res_sample.size() == Lanes) begin
          if (item_due) $error("model: two beats due in one cycle");
          item_due = 1;
          item_beat.data = '0;
          item_beat.user = '0;
          for (int k = 0; k < Lanes; k++) begin
            item_beat.data[8*k+:8] = res_sample[k];
            item_beat.user[k] = res_bit[k];
          end
          item_beat.keep = 8'hff;
          item_beat.last = 0;
          item_beat.dest = in.zone;
          res_sample.delete();
          res_bit.delete();
        end
      end
    end
    if (in.finish) begin
      item_close = 1;
      item_beat.data = '0;
      item_beat.user = '0;
      item_beat.keep = '0;
      item_beat.last = 1;
      item_beat.dest = in.zone;
      for (int k = 0; k < res_sample.size(); k++) begin
        item_beat.data[8*k+:8] = res_sample[k];
        item_beat.user[k] = res_bit[k];
        item_beat.keep[k] = 1;
      end
      item_bauds = bauds;
      item_found = in.sync_found;
      item_miss = in.sync_miss;
      item_acq_fail = in.acq_fail;
      item_zone_err = in.zone_err;
      res_sample.delete();
      res_bit.delete();
    end
  endfunction

endclass
