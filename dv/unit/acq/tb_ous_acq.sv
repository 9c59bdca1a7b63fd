// Unit testbench of ous_acq against the acquisition model of the datapath model
module tb_ous_acq;
  import ous_model_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam longint One = longint'(1) <<< OUS_FRAC_W;
  localparam int InLat = OUS_LAT_FE + OUS_LAT_FSE;
  localparam int OutLat = OUS_LAT_ACQ;
  localparam int StartLat = OUS_LAT_NCO + 1 - InLat;
  localparam int BadLat = OUS_LAT_NCO + OUS_LAT_ITP + OUS_LAT_TL + OUS_LAT_SM - InLat;

  // Clock and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [OUS_LANES*OUS_FSE_W-1:0] fse_data = '0;
  logic [OUS_SF_W-1:0] fse_sf = '0;
  logic fse_hold = 1'b0;
  logic [23:0] cfg_step = 24'h800000;
  logic [23:0] cfg_rstep = '0;
  logic [31:0] cfg_acq_mode = '0;
  logic [31:0] cfg_acq_win = '0;
  logic [31:0] cfg_acq_limit = '0;
  logic [31:0] cfg_acq_ref = '0;
  logic [8:0] cfg_offset = '0;
  logic [159:0] cfg_jeq = '0;
  logic [OUS_PHASE_W-1:0] itp_start_phase = '0;
  logic acq_handoff;
  logic acq_release;
  logic [OUS_ADJ_W-1:0] acq_jump;
  logic [OUS_STEP_W-1:0] acq_step;
  logic acq_fail;
  logic acq_bad;
  logic acq_rb_valid;
  logic [31:0] acq_rb_step;
  logic [31:0] acq_rb_phase;
  logic [31:0] acq_rb_mag;

  always #1.5 clk = ~clk;

  ous_acq #(
      .READERS(1)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .fse_data       (fse_data),
      .fse_sf         (fse_sf),
      .fse_hold       (fse_hold),
      .cfg_step       (cfg_step),
      .cfg_rstep      (cfg_rstep),
      .cfg_acq_mode   (cfg_acq_mode),
      .cfg_acq_win    (cfg_acq_win),
      .cfg_acq_limit  (cfg_acq_limit),
      .cfg_acq_ref    (cfg_acq_ref),
      .cfg_offset     (cfg_offset),
      .cfg_jeq        (cfg_jeq),
      .itp_start_phase(itp_start_phase),
      .acq_handoff    (acq_handoff),
      .acq_release    (acq_release),
      .acq_jump       (acq_jump),
      .acq_step       (acq_step),
      .acq_fail       (acq_fail),
      .acq_bad        (acq_bad),
      .acq_rb_valid   (acq_rb_valid),
      .acq_rb_step    (acq_rb_step),
      .acq_rb_phase   (acq_rb_phase),
      .acq_rb_mag     (acq_rb_mag)
  );

  // One planned sector
  typedef struct {
    int gap;
    bit same_zone;
    int beats;
    bit zone_err;
    bit bypass;
    longint step;
    longint start_phase;
    real ppm;
    real pw50;
    real offset;
    real amplitude;
    real snr_db;
    int settle;
    int window;
    int block;
    int lag;
    int deadline;
    int dmin;
    int hold_first;
    int hold_beats;
    int hold2_first;
    int hold2_beats;
  } plan_t;

  plan_t plans[$];
  ous_acq_model model;
  ous_beat beats[$];
  bit [31:0] stages[$][OUS_ZONE_WORDS];
  longint phase_of[$];
  int sector_of[$];

  // Results
  int errors;
  int checks;
  int releases;
  int handoffs;
  int fails[4];
  int valid_fails;
  int discarded;
  int bad_checked;
  string test_name;
  int unsigned seed;

  // Accuracy of the hand-offs against the preamble sent
  real phase_sum[3];
  real phase_square[3];
  real phase_worst[3];
  real ppm_sum[3];
  real ppm_square[3];
  real ppm_worst[3];
  int accuracy_count[3];

  function automatic real uniform(real low, real high);
    return low + (high - low) * real'($urandom()) / 4294967295.0;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = uniform(1.0e-9, 1.0);
    u2 = uniform(0.0, 1.0);
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic longint step_code(real osr);
    return longint'($rtoi(osr * real'(One) + 0.5));
  endfunction

  function automatic plan_t random_plan(int kind);
    plan_t p;
    real osr;
    osr = uniform(1.25, 3.33);
    p.gap = ($urandom_range(1) == 0) ? $urandom_range(0, 12) : $urandom_range(34, 60);
    p.same_zone = 0;
    p.beats = $urandom_range(60, 120);
    p.zone_err = 0;
    p.bypass = 0;
    p.step = step_code(osr);
    p.start_phase = longint'($urandom_range(0, 32'(longint'(8) * One - p.step - 65536)));
    if (p.start_phase > 15 * One / 4) p.start_phase = p.start_phase % (15 * One / 4);
    p.ppm = uniform(-2500.0, 2500.0);
    p.pw50 = uniform(1.6, 2.6);
    p.offset = uniform(-0.5, 0.5);
    p.amplitude = uniform(60.0, 200.0);
    p.snr_db = ($urandom_range(1) == 1) ? 16.0 : 0.0;
    p.settle = 16;
    p.window = 96;
    p.block = 2;
    p.lag = 3;
    p.deadline = 160;
    p.dmin = 1;
    p.hold_first = -1;
    p.hold_beats = 0;
    p.hold2_first = -1;
    p.hold2_beats = 0;
    case (kind)
      // Any zone fields, holds and lengths. With kind 7 every sector follows
      // within 8 to 12 beats and may bring a new zone, so the last sector is
      // still in the unit when the fields change. The fields stay steady for
      // the 7 cycles before the start beat reaches the unit, as the staging
      // does from the rise of the read gate.
      1, 7: begin
        p.settle = $urandom_range(0, 40);
        p.window = $urandom_range(8, 112 - p.settle);
        p.block = $urandom_range(0, 3);
        p.lag = $urandom_range(0, 9);
        p.deadline = $urandom_range(40, 400);
        p.dmin = ($urandom_range(3) == 0) ? $urandom_range(0, 200) : $urandom_range(0, 4);
        if ($urandom_range(2) == 0) begin
          p.hold_first = $urandom_range(0, p.beats);
          p.hold_beats = $urandom_range(1, 8);
        end
        if ($urandom_range(4) == 0) begin
          p.hold2_first = $urandom_range(0, p.beats);
          p.hold2_beats = $urandom_range(1, 3);
        end
        if ($urandom_range(7) == 0) p.beats = $urandom_range(1, 40);
        if ($urandom_range(15) == 0) p.zone_err = 1;
        if ($urandom_range(15) == 0) p.bypass = 1;
      end
      // Holds inside and after the window, and over the deadline
      2: begin
        p.hold_first = $urandom_range(4, 45);
        p.hold_beats = $urandom_range(1, 12);
        p.deadline = $urandom_range(120, 220);
        p.beats = 110;
      end
      // Deadlines around the window end
      3: begin
        p.deadline = $urandom_range(100, 130);
        if ($urandom_range(1) == 0) begin
          p.hold_first = $urandom_range(20, 40);
          p.hold_beats = $urandom_range(1, 6);
        end
      end
      // Short sectors, back to back, with zone errors between
      4: begin
        p.beats = $urandom_range(1, 50);
        p.gap = $urandom_range(0, 3);
        p.zone_err = ($urandom_range(5) == 0);
      end
      // Thresholds around the magnitude
      5: p.dmin = $urandom_range(0, 40);
      // Fields from the command line, for reproducing a case
      6: begin
        void'($value$plusargs("SETTLE=%d", p.settle));
        void'($value$plusargs("WINDOW=%d", p.window));
        void'($value$plusargs("BLOCK=%d", p.block));
        void'($value$plusargs("LAG=%d", p.lag));
        void'($value$plusargs("DEADLINE=%d", p.deadline));
        p.snr_db = 0.0;
        p.gap = 40;
      end
      default: ;
    endcase
    return p;
  endfunction

  // Zone words of a plan
  function automatic void plan_stage(plan_t p, output bit [31:0] stage[OUS_ZONE_WORDS]);
    foreach (stage[w]) stage[w] = 32'($urandom());
    stage[OUS_ZW_STEP] = 32'(p.step);
    stage[OUS_ZW_RSTEP] = 32'(((longint'(1) <<< 46) + p.step / 2) / p.step);
    stage[OUS_ZW_ACQ_MODE] = {$urandom_range(65535)} & 32'h0000_FFFF;
    stage[OUS_ZW_ACQ_MODE][OUS_ZF_BYPASS] = p.bypass;
    stage[OUS_ZW_ACQ_MODE][31:17] = 15'($urandom());
    stage[OUS_ZW_ACQ_WIN] = 32'(p.settle | (p.window << 8) | (p.block << 16) | (p.lag << 18)) |
        (32'($urandom()) & 32'hFFC0_0000);
    stage[OUS_ZW_ACQ_LIMIT] = 32'(p.deadline | (p.dmin << 16));
    stage[OUS_ZW_ACQ_REF] = 32'h8000 | (32'($urandom()) & 32'hFFFF_0000);
  endfunction

  // Equalizer output of a Lorentzian 2T preamble with random data after it.
  // Bit centres lie at P_s + offset * T + k * T samples from the start beat.
  function automatic void plan_samples(plan_t p, int lead, output int y[$]);
    real spb;
    real first;
    real edge_time[$];
    real edge_sign[$];
    real sigma;
    real t;
    real x;
    real sum;
    int level;
    int next_level;
    int low;
    int total;
    y.delete();
    spb = real'(p.step) / real'(One) * (1.0 + p.ppm * 1.0e-6);
    first = real'(p.start_phase) / real'(One) + (p.offset - 0.5) * spb + real'(lead * OUS_LANES);
    level = -1;
    for (int k = -40; k < 200; k++) begin
      if (k < 150) next_level = ((((k % 4) + 4) % 4) < 2) ? 1 : -1;
      else next_level = $urandom_range(1) ? 1 : -1;
      if (next_level != level) begin
        edge_time.push_back(first + real'(k) * spb);
        edge_sign.push_back(real'(next_level - level) / 2.0);
      end
      level = next_level;
    end
    sigma = (p.snr_db > 0.0) ? p.amplitude * $sqrt(spb / $pow(10.0, p.snr_db / 10.0)) : 0.0;
    total = OUS_LANES * (lead + p.beats + 1);
    low = 0;
    for (int n = 0; n < total; n++) begin
      t = real'(n);
      sum = 0.0;
      while (low < edge_time.size() && edge_time[low] < t - 20.0 * p.pw50 * spb) low++;
      for (int e = low; e < edge_time.size(); e++) begin
        x = 2.0 * (t - edge_time[e]) / (p.pw50 * spb);
        if (x < -40.0) break;
        sum += edge_sign[e] / (1.0 + x * x);
      end
      sum = p.amplitude * sum + sigma * gauss();
      y.push_back(int'(ous_sat(longint'($rtoi($floor(sum + 0.5))), OUS_FSE_W)));
    end
  endfunction

  // Beats of the whole run, from the plans
  function automatic void build();
    int y[$];
    int lead;
    int index;
    bit [31:0] stage[OUS_ZONE_WORDS];
    bit [31:0] new_stage[OUS_ZONE_WORDS];
    bit [31:0] idle[OUS_ZONE_WORDS];
    longint switch_at;
    longint last_start;
    ous_beat b;
    index = 0;
    last_start = 0;
    beats.delete();
    stages.delete();
    phase_of.delete();
    sector_of.delete();
    foreach (idle[w]) idle[w] = '0;
    idle[OUS_ZW_STEP] = 32'h0080_0000;
    foreach (plans[n]) begin
      lead = plans[n].gap;

      // A new zone reaches cfg_* only once the last sector's capture lock
      // is over, and it is steady for the 7 cycles before the start beat
      // gets here, as the staging is at the top level
      if (n > 0 && !plans[n].same_zone) begin
        switch_at = last_start + OUS_CAPTURE_LOCK - InLat;
        if (switch_at < index) switch_at = index;
        if (index + lead < switch_at + InLat) lead = int'(switch_at + InLat - index);
      end else begin
        switch_at = index;
        if (n == 0 && lead < InLat) lead = InLat;
      end
      plans[n].gap = lead;
      new_stage = stage;
      if (!plans[n].same_zone) plan_stage(plans[n], new_stage);
      plan_samples(plans[n], lead, y);
      for (int m = 0; m < lead + plans[n].beats + 1; m++) begin
        b = new();
        b.clear(index);
        if (m == lead) begin
          b.sf[OUS_SF_START] = 1;
          if (plans[n].zone_err) begin
            b.sf[OUS_SF_END]  = 1;
            b.sf[OUS_SF_ZERR] = 1;
          end else b.sf[OUS_SF_ACTIVE] = 1;
        end else if (m > lead && m < lead + plans[n].beats && !plans[n].zone_err) begin
          b.sf[OUS_SF_ACTIVE] = 1;
        end else if (m == lead + plans[n].beats && !plans[n].zone_err && plans[n].beats > 0) begin
          b.sf[OUS_SF_END] = 1;
        end
        b.hold = (plans[n].hold_first >= 0 && m - lead >= plans[n].hold_first &&
                  m - lead < plans[n].hold_first + plans[n].hold_beats) ||
            (plans[n].hold2_first >= 0 && m - lead >= plans[n].hold2_first &&
             m - lead < plans[n].hold2_first + plans[n].hold2_beats) ||
            ($urandom_range(60) == 0);
        for (int i = 0; i < OUS_LANES; i++) b.fse_y[i] = y[OUS_LANES*m+i];
        if (index >= switch_at) stage = new_stage;
        if (m == lead) last_start = index;
        beats.push_back(b);
        stages.push_back(stage);
        phase_of.push_back(plans[n].start_phase);
        sector_of.push_back(n);
        index++;
      end
    end

    // The staging of the last sector stays on the inputs while the pipe drains
    for (int m = 0; m < OutLat + StartLat + 8; m++) begin
      b = new();
      b.clear(index);
      beats.push_back(b);
      stages.push_back(stage);
      phase_of.push_back(phase_of[$]);
      sector_of.push_back(sector_of[$]);
      index++;
    end
  endfunction

  function automatic void error(string what);
    errors++;
    if (errors <= 30) $display("ERROR %s", what);
  endfunction

  // Accuracy of a hand-off against the preamble that was sent
  function automatic void measure(ous_acq_sector s, plan_t p);
    real spb;
    real want;
    real got;
    real error;
    real ppm;
    int bin;
    spb = real'(p.step) / real'(One) * (1.0 + p.ppm * 1.0e-6);
    want = p.offset + real'(s.handoff_bidx) * (spb - real'(p.step) / real'(One)) / spb;
    got = real'(s.jump) / real'(One) / spb;
    error = got - want;
    error = error - $floor(error + 0.5);
    ppm = (real'(s.step_estimate) / (spb * real'(One)) - 1.0) * 1.0e6;
    bin = (p.snr_db > 0.0) ? 1 : 0;
    if (p.step < step_code(1.7)) bin = (p.snr_db > 0.0) ? 2 : bin;
    if (p.settle != 16 || p.window != 96 || p.block != 2 || p.lag != 3) return;
    accuracy_count[bin]++;
    phase_sum[bin] += error;
    phase_square[bin] += error * error;
    ppm_sum[bin] += ppm;
    ppm_square[bin] += ppm * ppm;
    if ((error < 0 ? -error : error) > phase_worst[bin]) phase_worst[bin] = (error < 0 ? -error : error);
    if ((ppm < 0 ? -ppm : ppm) > ppm_worst[bin]) ppm_worst[bin] = (ppm < 0 ? -ppm : ppm);
  endfunction

  // Plan and model state of the sector of beat t, once per sector
  int described = -1;
  function automatic void describe(int t);
    plan_t p;
    ous_acq_sector s;
    if (sector_of[t] == described || errors > 30) return;
    described = sector_of[t];
    p = plans[sector_of[t]];
    s = beats[t].acq;
    $display("NOTE sector %0d: gap %0d step %06h beats %0d settle %0d window %0d block %0d lag %0d deadline %0d dmin %0d hold %0d+%0d %0d+%0d zerr %0b bypass %0b",
             sector_of[t], p.gap, p.step, p.beats, p.settle, p.window, p.block, p.lag, p.deadline, p.dmin,
             p.hold_first, p.hold_beats, p.hold2_first, p.hold2_beats, p.zone_err, p.bypass);
    if (s != null) begin
      string blocks;
      string holds;
      blocks = "";
      holds = "";
      for (int m = 0; m < 16; m++) blocks = {blocks, s.block_done[m] ? (s.block_hold[m] ? "h" : "v") : "."};
      for (int k = s.start_beat; k < s.start_beat + p.beats && k < beats.size(); k++)
        if (beats[k].hold) holds = {holds, $sformatf(" %0d", k - s.start_beat)};
      $display("NOTE   blocks %s, hold beats%s", blocks, holds);
    end
    if (s != null)
      $display("NOTE   model: start %0d, window end beat %0d block %0d, pairs %0d, accepted %0d, mag %0d, released %0b at %0d cause %0d, D %0d %0d alpha %0d SP %0d %0d beta %0d rate %0d",
               s.start_beat, s.window_beat, s.block_end, s.pairs, s.accepted, s.magnitude, s.released,
               s.handoff_beat, s.fail_cause, s.d_re, s.d_im, s.alpha, s.sum_i, s.sum_q, s.beta, s.rate);
  endfunction

  // Compare the unit's outputs in the cycle of NCO beat t's decision
  task automatic compare(int t);
    ous_beat b;
    ous_acq_sector s;
    bit release_expected;
    bit [31:0] rb_step;
    b = beats[t];
    model.decide(b);

    // A failure on the end beat only marks the sector, so nothing goes to the NCO
    release_expected = b.acq_release && !b.is_end();
    checks++;
    if (acq_release !== release_expected || acq_handoff !== b.acq_handoff ||
        acq_fail !== model.ev_fail || acq_rb_valid !== model.ev_write)
      describe(t);
    if (acq_release !== release_expected || acq_handoff !== b.acq_handoff ||
        acq_fail !== model.ev_fail || acq_rb_valid !== model.ev_write)
      error($sformatf(
            "beat %0d: release %b handoff %b fail %b rb_valid %b, model %b %b %b %b", t, acq_release,
            acq_handoff, acq_fail, acq_rb_valid, release_expected, b.acq_handoff, model.ev_fail,
            model.ev_write));
    if (b.acq_handoff && (acq_jump !== OUS_ADJ_W'(b.acq_jump) || acq_step !== 24'(b.acq_step)))
      error($sformatf("beat %0d: jump %0d step %06h, model %0d %06h", t, $signed(acq_jump), acq_step,
                      b.acq_jump, 24'(b.acq_step)));
    if (!model.ev_write && acq_rb_valid === 1'b1)
      error($sformatf("beat %0d: readback %08h %08h %08h where the model writes none", t, acq_rb_step,
                      acq_rb_phase, acq_rb_mag));
    if (model.ev_write &&
        (acq_rb_step !== model.ev_step || acq_rb_phase !== model.ev_phase || acq_rb_mag !== model.ev_mag))
      describe(t);
    if (model.ev_write &&
        (acq_rb_step !== model.ev_step || acq_rb_phase !== model.ev_phase || acq_rb_mag !== model.ev_mag))
      error($sformatf(
            "beat %0d: readback %08h %08h %08h, model %08h %08h %08h", t, acq_rb_step, acq_rb_phase,
            acq_rb_mag, model.ev_step, model.ev_phase, model.ev_mag));
    if (!b.acq_release) return;
    s = b.acq;
    releases++;
    if (s.handoff) begin
      handoffs++;
      measure(s, plans[sector_of[t]]);
    end else begin
      fails[s.fail_cause]++;
      if (s.estimate_valid) valid_fails++;
    end
    discarded += s.blocks_discarded;
  endtask

  // Run the beats from reset, one a cycle
  task automatic run(int reset_at);
    model = new();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < beats.size(); c++) begin
      @(negedge clk);

      // Reset in mid-traffic: drop what is in flight and start over
      if (c == reset_at) begin
        rst_n = 1'b0;
        model.reset();
        for (int k = 0; k < c; k++) beats[k].acq = null;
        @(negedge clk);
        rst_n = 1'b1;
      end

      // Beat c and its staging; the start phase appears as the NCO sends it
      for (int i = 0; i < OUS_LANES; i++) fse_data[OUS_FSE_W*i+:OUS_FSE_W] = OUS_FSE_W'(beats[c].fse_y[i]);
      fse_sf = beats[c].sf;
      fse_hold = beats[c].hold;
      cfg_step = stages[c][OUS_ZW_STEP][23:0];
      cfg_rstep = stages[c][OUS_ZW_RSTEP][23:0];
      cfg_acq_mode = stages[c][OUS_ZW_ACQ_MODE];
      cfg_acq_win = stages[c][OUS_ZW_ACQ_WIN];
      cfg_acq_limit = stages[c][OUS_ZW_ACQ_LIMIT];
      cfg_acq_ref = stages[c][OUS_ZW_ACQ_REF];
      if (c >= StartLat && beats[c-StartLat].is_capture())
        itp_start_phase = OUS_PHASE_W'(phase_of[c-StartLat]);
      model.process(beats[c], stages[c]);
      if (beats[c].is_capture() && beats[c].acq != null) beats[c].acq.start_phase = phase_of[c];

      // Outputs for the beat whose decision is due now
      #1.2;
      if (c >= OutLat && !(reset_at >= 0 && c >= reset_at && c - OutLat < reset_at)) compare(c - OutLat);
      else if (acq_release !== 1'b0 || acq_fail !== 1'b0 || acq_rb_valid !== 1'b0)
        error($sformatf("cycle %0d: output with no decision due", c));

      // The bad flag meets the end beat at the packer
      if (c >= BadLat && beats[c-BadLat].is_end() &&
          !(reset_at >= 0 && c >= reset_at && c - BadLat < reset_at)) begin
        checks++;
        bad_checked++;
        if (acq_bad !== beats[c-BadLat].acq_fail)
          error($sformatf("end beat %0d: acq_bad %b, model %b", c - BadLat, acq_bad,
                          beats[c-BadLat].acq_fail));
      end
    end
  endtask

  function automatic void report_accuracy();
    string names[3];
    real mean;
    real rms;
    names = '{"noiseless", "16 dB at OSR 1.7 and above", "16 dB at OSR below 1.7"};
    for (int bin = 0; bin < 3; bin++) begin
      if (accuracy_count[bin] == 0) continue;
      mean = phase_sum[bin] / accuracy_count[bin];
      rms = $sqrt(phase_square[bin] / accuracy_count[bin]);
      $display("MEASURE acq %s: %0d hand-offs, phase error mean %0.4f T rms %0.4f T worst %0.4f T, step mean %0.0f ppm rms %0.0f ppm worst %0.0f ppm",
               names[bin], accuracy_count[bin], mean, rms, phase_worst[bin],
               ppm_sum[bin] / accuracy_count[bin], $sqrt(ppm_square[bin] / accuracy_count[bin]),
               ppm_worst[bin]);
    end
  endfunction

  initial begin
    int kind;
    int count;
    int reset_at;
    test_name = "random";
    seed = 1;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    errors = 0;
    checks = 0;
    releases = 0;
    handoffs = 0;
    foreach (fails[i]) fails[i] = 0;
    valid_fails = 0;
    discarded = 0;
    bad_checked = 0;
    for (int bin = 0; bin < 3; bin++) begin
      phase_sum[bin] = 0.0;
      phase_square[bin] = 0.0;
      phase_worst[bin] = 0.0;
      ppm_sum[bin] = 0.0;
      ppm_square[bin] = 0.0;
      ppm_worst[bin] = 0.0;
      accuracy_count[bin] = 0;
    end
    reset_at = -1;
    count = 24;
    case (test_name)
      "random": kind = 1;
      "hold": kind = 2;
      "deadline": kind = 3;
      "short": kind = 4;
      "low_d": kind = 5;
      "fields": kind = 6;
      "close": kind = 7;
      "sweep": kind = 0;
      default: begin
        $display("ERROR unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    plans.delete();
    if (test_name == "sweep") begin
      real osr[7];
      real pw50[3];
      plan_t p;
      osr = '{1.25, 1.6, 2.0, 2.5, 2.67, 3.0, 3.33};
      pw50 = '{1.6, 2.1, 2.6};
      foreach (osr[i])
      foreach (pw50[j])
      for (int noise = 0; noise < 2; noise++) begin
        p = random_plan(0);
        p.step = step_code(osr[i]);
        p.pw50 = pw50[j];
        p.snr_db = noise ? 16.0 : 0.0;
        p.beats = 70 + $rtoi(112.0 * osr[i] / 8.0);
        plans.push_back(p);
      end
    end else begin
      for (int n = 0; n < count; n++) begin
        plan_t p;
        p = random_plan((n % 4 == 3 && kind != 6) ? 0 : kind);
        if (kind == 7) p.gap = $urandom_range(8, 12);

        // The staging can only change through a copy of 33 cycles after the
        // gate falls, so a sector that follows closely keeps the zone
        if (n > 0 && p.gap < 34 && kind != 7) begin
          p.same_zone = 1;
          p.step = plans[n-1].step;
          p.bypass = plans[n-1].bypass;
          p.settle = plans[n-1].settle;
          p.window = plans[n-1].window;
          p.block = plans[n-1].block;
          p.lag = plans[n-1].lag;
          p.deadline = plans[n-1].deadline;
          p.dmin = plans[n-1].dmin;
        end
        plans.push_back(p);
      end
    end
    build();
    if (test_name == "random" && seed % 2 == 0) reset_at = beats.size() / 2;
    run(reset_at);
    report_accuracy();
    $display("acq %s: %0d checks, %0d releases, %0d hand-offs, failures %0d deadline %0d magnitude %0d end (%0d with an estimate), %0d blocks discarded",
             test_name, checks, releases, handoffs, fails[1], fails[2], fails[3], valid_fails,
             discarded);
    if (checks == 0) error("nothing compared");
    if (bad_checked == 0) error("no end beat reached the bad flag");
    if (handoffs == 0 && test_name != "short") error("no hand-off reached");
    if (test_name == "hold" && discarded == 0) error("no block discarded under hold");
    if (test_name == "deadline" && fails[1] == 0) error("no deadline failure reached");
    if (test_name == "short" && fails[3] == 0) error("no sector-end failure reached");
    if (test_name == "low_d" && fails[2] == 0) error("no magnitude failure reached");
    if (errors == 0) begin
      $display("PASS acq %s seed %0d", test_name, seed);
      $finish;
    end
    $display("FAIL acq %s seed %0d: %0d errors", test_name, seed, errors);
    $fatal(1, "acq unit test failed");
  end
endmodule
