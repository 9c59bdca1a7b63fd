// Register file, zone table and read-gate sequencer model

class ous_ctl_model;

  localparam int WINDOW = 0;
  localparam int HIST = 64;
  localparam int COPY_CYCLES = 33;
  localparam int READERS = OUS_TB_READERS;

  // STATUS and IRQ_EN, with FREQ_LIM above the bits of the include file
  localparam int ST_FREQ_LIM = 10;
  localparam int ST_BITS = 11;

  // Volatile registers kept in the history
  localparam int V_STATUS = 0;
  localparam int V_SEQ = 1;
  localparam int V_SYNC_INDEX = 2;
  localparam int V_SYNC_TIME = 3;
  localparam int V_SECTOR_INFO = 4;
  localparam int V_SECTOR_COUNT = 5;
  localparam int V_NCO_STEP = 6;
  localparam int V_IRQ = 7;
  localparam int V_ACQ_STEP = 8;
  localparam int V_ACQ_PHASE = 9;
  localparam int V_ACQ_MAG = 10;
  localparam int V_COUNT = 11;

  // Zone table, two banks
  bit [31:0] mem[2][OUS_ZONES][OUS_ZONE_WORDS];
  bit known[2][OUS_ZONES][OUS_ZONE_WORDS];
  bit [15:0] active;
  bit [15:0] valid;

  // Registers
  bit [ST_BITS-1:0] status;
  bit [ST_BITS-1:0] irq_en;
  bit [31:0] sync_pattern;
  bit [31:0] sync_ctrl;
  bit [31:0] sync_window;
  bit [31:0] ta_ctrl;
  bit [31:0] dropout_ctrl;
  bit [15:0] sync_index;
  bit [21:0] sync_time;
  bit [21:0] sector_info;
  bit [15:0] sector_count;
  bit [23:0] nco_step;
  bit [31:0] acq_step;
  bit [31:0] acq_phase;
  bit [31:0] acq_mag;

  // Tap snapshot of every reader: request, result, and what the
  // datapath shows this cycle
  bit snap_pending;
  bit snap_at_end;
  bit snap_done;
  int snap_tap[READERS][OUS_FSE_TAPS];
  int fse_taps_now[READERS][OUS_FSE_TAPS];
  bit fse_end_now;
  int snapshots;

  // Sequencer
  bit [3:0] staged_zone;
  bit [3:0] sector_zone;
  bit staged_valid;
  bit stale_flag;
  bit copying;
  int copy_count;
  int lock_count;
  bit open;
  bit gate_prev;
  bit [31:0] staging[OUS_ZONE_WORDS];

  // Fields the datapath sees in the current cycle, before the edge
  bit [31:0] cfg_stage[OUS_ZONE_WORDS];
  bit [31:0] cfg_sync_pattern;
  bit [31:0] cfg_sync_ctrl;
  bit [31:0] cfg_sync_window;
  bit [31:0] cfg_ta_ctrl;
  bit [31:0] cfg_dropout_ctrl;

  // APB access in progress. One that reached its access phase before or in
  // reset completes after it as one in its access phase in the first cycle
  // after reset would. Its wait count is not specified, so any is taken.
  int apb_cycles;
  bit apb_crossed_reset;
  bit first_after_reset;

  // History of volatile registers, indexed by cycle. Every read is compared
  // with the value of its own cycle; events are applied from the cycle in
  // which the interface specification makes them read new.
  localparam int EV_STATUS = 0;
  localparam int EV_SECTOR_COUNT = 1;
  localparam int EV_SECTOR_INFO = 2;
  localparam int EV_SYNC = 3;
  localparam int EV_NCO_STEP = 4;
  localparam int EV_ACQ = 5;

  typedef struct {
    longint cycle;
    int kind;
    longint value;
    longint extra;
  } event_t;
  event_t events[$];
  bit [31:0] hist[HIST][V_COUNT];
  longint hist_cycle[HIST];

  typedef struct {
    longint    cycle;
    int        index;
    bit [31:0] got;
    bit [11:0] addr;
  } late_check_t;
  late_check_t late[$];
  int first_reads[V_COUNT];
  int last_reads[V_COUNT];

  // Counts seen by the tests
  longint now;
  int rises;
  int zone_errors;
  int copies_done;
  int apb_transfers;
  int apb_crossed;
  int apb_crossed_waits;
  ous_apb_xfer_t last_xfer;
  bit last_xfer_valid;

  bit debug;

  function new();
    debug = $test$plusargs("SEQ_DEBUG");
    foreach (known[b, z, w]) known[b][z][w] = 1'b0;
    now = 0;
    rises = 0;
    zone_errors = 0;
    copies_done = 0;
    apb_transfers = 0;
    apb_crossed = 0;
    apb_crossed_waits = 0;
    snapshots = 0;
    foreach (first_reads[i]) begin
      first_reads[i] = 0;
      last_reads[i] = 0;
    end
    foreach (fse_taps_now[r, m]) fse_taps_now[r][m] = 0;
    fse_end_now = 1'b0;
    foreach (hist_cycle[i]) hist_cycle[i] = -1;
    reset();
  endfunction

  // Register state after reset; the zone table keeps its words
  function void reset();
    active = '0;
    valid = '0;
    status = '0;
    irq_en = '0;
    sync_pattern = '0;
    sync_ctrl = '0;
    sync_window = '0;
    ta_ctrl = '0;
    dropout_ctrl = '0;
    sync_index = '0;
    sync_time = '0;
    sector_info = '0;
    sector_count = '0;
    nco_step = '0;
    snap_pending = 1'b0;
    snap_at_end = 1'b0;
    snap_done = 1'b0;
    foreach (snap_tap[r, m]) snap_tap[r][m] = 0;
    acq_step = '0;
    acq_phase = '0;
    acq_mag = '0;
    staged_zone = '0;
    sector_zone = '0;
    staged_valid = 1'b0;
    stale_flag = 1'b1;
    copying = 1'b0;
    copy_count = 0;
    lock_count = 0;
    open = 1'b0;
    gate_prev = 1'b0;
    apb_cycles = 0;
    apb_crossed_reset = 1'b0;
    first_after_reset = 1'b0;
    late.delete();
    events.delete();
  endfunction

  // Zone table word as software sees it, from the shadow bank
  function bit shadow_known(int zone, int word);
    return known[!active[zone]][zone][word];
  endfunction

  function bit [31:0] live_word(int zone, int word);
    return mem[active[zone]][zone][word];
  endfunction

  bit [3:0] zone_sel_before;

  function bit stale_now(bit [3:0] zone_sel);
    return stale_flag || (zone_sel != staged_zone);
  endfunction

  function bit [31:0] seq_status(bit [3:0] zone_sel);
    bit [31:0] v;
    v = '0;
    v[OUS_SEQ_ZONE_LSB+:4] = staged_zone;
    v[OUS_SEQ_VALID] = staged_valid;
    v[OUS_SEQ_STALE] = stale_now(zone_sel);
    v[OUS_SEQ_COPY] = copying;
    v[OUS_SEQ_OPEN] = open;
    v[OUS_SEQ_LOCK] = (lock_count != 0);
    return v;
  endfunction

  // Snapshot words of every reader, LMS_TAP then LMS_TAP1
  function bit is_snap_word(bit [11:0] addr);
    return addr >= OUS_REG_LMS_TAP0 && addr < OUS_REG_LMS_TAP0 + READERS * OUS_LMS_TAP_STRIDE &&
        (addr - OUS_REG_LMS_TAP0) % OUS_LMS_TAP_STRIDE < 4 * OUS_LMS_TAP_WORDS;
  endfunction

  // Address decode: returns 1 for a legal access
  function bit legal(bit [11:0] addr, bit write, bit [3:0] strb);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr >= OUS_ZONE_BASE) return !write || (strb == 4'hF);
    if (is_snap_word(addr)) return !write;
    case (addr)
      OUS_REG_ID, OUS_REG_CONFIG, OUS_REG_ZONE_ACTIVE, OUS_REG_ZONE_VALID, OUS_REG_SEQ_STATUS,
      OUS_REG_SYNC_INDEX, OUS_REG_SYNC_TIME, OUS_REG_SECTOR_INFO, OUS_REG_SECTOR_COUNT,
      OUS_REG_NCO_STEP, OUS_REG_ACQ_STEP, OUS_REG_ACQ_PHASE, OUS_REG_ACQ_MAG:
      return !write;
      OUS_REG_STATUS, OUS_REG_IRQ_EN, OUS_REG_ZONE_COMMIT, OUS_REG_ZONE_INVAL,
      OUS_REG_SYNC_PATTERN, OUS_REG_SYNC_CTRL, OUS_REG_SYNC_WINDOW, OUS_REG_TA_CTRL,
      OUS_REG_DROPOUT_CTRL, OUS_REG_LMS_SNAP:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // History index of a volatile register, -1 for a steady one
  function int volatile_index(bit [11:0] addr);
    case (addr)
      OUS_REG_STATUS: return V_STATUS;
      OUS_REG_SEQ_STATUS: return V_SEQ;
      OUS_REG_SYNC_INDEX: return V_SYNC_INDEX;
      OUS_REG_SYNC_TIME: return V_SYNC_TIME;
      OUS_REG_SECTOR_INFO: return V_SECTOR_INFO;
      OUS_REG_SECTOR_COUNT: return V_SECTOR_COUNT;
      OUS_REG_NCO_STEP: return V_NCO_STEP;
      OUS_REG_ACQ_STEP: return V_ACQ_STEP;
      OUS_REG_ACQ_PHASE: return V_ACQ_PHASE;
      OUS_REG_ACQ_MAG: return V_ACQ_MAG;
      default: return -1;
    endcase
  endfunction

  // Read data of a legal read in the current cycle
  function bit [31:0] read_value(bit [11:0] addr, bit [3:0] zone_sel, output bit is_known);
    int zone;
    int word;
    is_known = 1'b1;
    if (addr >= OUS_ZONE_BASE) begin
      zone = (addr - OUS_ZONE_BASE) >> 7;
      word = addr[6:2];
      is_known = shadow_known(zone, word);
      return mem[!active[zone]][zone][word];
    end
    if (is_snap_word(addr))
      return snap_word((addr - OUS_REG_LMS_TAP0) / OUS_LMS_TAP_STRIDE,
                       ((addr - OUS_REG_LMS_TAP0) % OUS_LMS_TAP_STRIDE) >> 2);
    case (addr)
      OUS_REG_ID: return OUS_ID_VALUE;
      OUS_REG_LMS_SNAP: return {29'h0, snap_done, snap_pending && snap_at_end, snap_pending};
      OUS_REG_CONFIG: return READERS;
      OUS_REG_STATUS: return 32'(status);
      OUS_REG_IRQ_EN: return 32'(irq_en);
      OUS_REG_ZONE_ACTIVE: return 32'(active);
      OUS_REG_ZONE_VALID: return 32'(valid);
      OUS_REG_SEQ_STATUS: return seq_status(zone_sel);
      OUS_REG_SYNC_PATTERN: return sync_pattern;
      OUS_REG_SYNC_CTRL: return sync_ctrl;
      OUS_REG_SYNC_WINDOW: return sync_window;
      OUS_REG_TA_CTRL: return ta_ctrl;
      OUS_REG_DROPOUT_CTRL: return dropout_ctrl;
      OUS_REG_SYNC_INDEX: return 32'(sync_index);
      OUS_REG_SYNC_TIME: return 32'(sync_time);
      OUS_REG_SECTOR_INFO: return 32'(sector_info);
      OUS_REG_SECTOR_COUNT: return 32'(sector_count);
      OUS_REG_NCO_STEP: return 32'(nco_step);
      OUS_REG_ACQ_STEP: return acq_step;
      OUS_REG_ACQ_PHASE: return acq_phase;
      OUS_REG_ACQ_MAG: return acq_mag;
      default: return 32'h0;
    endcase
  endfunction

  function bit [31:0] snap_word(int reader, int word);
    bit [31:0] v;
    v = '0;
    v[9:0] = 10'(snap_tap[reader][2*word]);
    v[25:16] = 10'(snap_tap[reader][2*word+1]);
    return v;
  endfunction

  function void take_snapshot();
    snap_tap = fse_taps_now;
    snap_done = 1'b1;
    snapshots++;
  endfunction

  function bit [31:0] strobe_mask(bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb, bit [31:0] fields);
    bit [31:0] m;
    m = strobe_mask(strb) & fields;
    return (old & ~m) | (data & m);
  endfunction

  // Effect of a legal write, at the edge that completes it
  bit pending_taken;

  function void apply_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    int zone;
    int word;
    bit [31:0] m;
    m = strobe_mask(strb);
    if (addr >= OUS_ZONE_BASE) begin
      zone = (addr - OUS_ZONE_BASE) >> 7;
      word = addr[6:2];
      mem[!active[zone]][zone][word] = data;
      known[!active[zone]][zone][word] = 1'b1;
      return;
    end
    case (addr)
      OUS_REG_STATUS: status = status & ~ST_BITS'(data & m);
      OUS_REG_IRQ_EN: irq_en = ST_BITS'(merge(32'(irq_en), data, strb, 32'h7FF));
      OUS_REG_ZONE_COMMIT:
      if (strb[0]) begin
        zone = data[3:0];
        active[zone] = !active[zone];
        valid[zone] = 1'b1;
        if (zone == staged_zone) stale_flag = 1'b1;
      end
      OUS_REG_ZONE_INVAL: begin
        valid = valid & ~16'(data & m);
        if (data[staged_zone] && m[staged_zone]) stale_flag = 1'b1;
      end
      OUS_REG_SYNC_PATTERN: sync_pattern = merge(sync_pattern, data, strb, 32'hFFFF_FFFF);
      OUS_REG_SYNC_CTRL: sync_ctrl = merge(sync_ctrl, data, strb, 32'h0000_3F01);
      OUS_REG_SYNC_WINDOW: sync_window = merge(sync_window, data, strb, 32'hFFFF_FFFF);
      OUS_REG_TA_CTRL: ta_ctrl = merge(ta_ctrl, data, strb, 32'h00FF_03FF);
      OUS_REG_DROPOUT_CTRL: dropout_ctrl = merge(dropout_ctrl, data, strb, 32'h00FF_3FFF);
      OUS_REG_LMS_SNAP:
      if (strb[0]) begin
        snap_pending = data[OUS_SNAP_TAKE] && data[OUS_SNAP_AT_END];
        snap_at_end = data[OUS_SNAP_AT_END];
        if (data[OUS_SNAP_TAKE] && !data[OUS_SNAP_AT_END]) take_snapshot();
        else if (data[OUS_SNAP_TAKE] && !pending_taken) snap_done = 1'b0;
      end
      default: ;
    endcase
  endfunction

  // An event whose register reads new `delay` cycles after this one
  function void schedule(int delay, int kind, longint value, longint extra = 0);
    event_t e;
    e.cycle = now + delay;
    e.kind = kind;
    e.value = value;
    e.extra = extra;
    events.push_back(e);
  endfunction

  // Events due in this cycle take effect before its reads
  function void apply_events();
    event_t keep[$];
    foreach (events[i]) begin
      if (events[i].cycle > now) begin
        keep.push_back(events[i]);
        continue;
      end
      case (events[i].kind)
        EV_STATUS: status[events[i].value] = 1'b1;
        EV_SECTOR_COUNT: sector_count++;
        EV_SECTOR_INFO: sector_info = 22'(events[i].value);
        EV_SYNC: begin
          sync_index = 16'(events[i].value);
          sync_time  = 22'(events[i].extra);
        end
        EV_NCO_STEP: nco_step = 24'(events[i].value);
        EV_ACQ: begin
          acq_step  = 32'(events[i].value);
          acq_phase = 32'(events[i].extra);
          acq_mag   = 32'(events[i].value >> 32);
        end
        default: ;
      endcase
    end
    events = keep;
  endfunction

  // Values of the volatile registers in the current cycle
  function void record(bit [3:0] zone_sel);
    int slot;
    slot = int'(now % HIST);
    hist_cycle[slot] = now;
    hist[slot][V_STATUS] = 32'(status);
    // Read data is registered, so the stale bit compares the zone select of
    // the cycle before the read completes
    hist[slot][V_SEQ] = seq_status(zone_sel_before);
    zone_sel_before = zone_sel;
    hist[slot][V_SYNC_INDEX] = 32'(sync_index);
    hist[slot][V_SYNC_TIME] = 32'(sync_time);
    hist[slot][V_SECTOR_INFO] = 32'(sector_info);
    hist[slot][V_SECTOR_COUNT] = 32'(sector_count);
    hist[slot][V_NCO_STEP] = 32'(nco_step);
    hist[slot][V_IRQ] = 32'(|(status & irq_en));
    hist[slot][V_ACQ_STEP] = acq_step;
    hist[slot][V_ACQ_PHASE] = acq_phase;
    hist[slot][V_ACQ_MAG] = acq_mag;
  endfunction

  // Compare a late check against the history around its cycle
  function void settle(const ref late_check_t c);
    bit [31:0] matched;
    bit found;
    int slot;
    bit [31:0] expect_now;
    matched = '0;
    found = 1'b0;
    expect_now = 'x;
    for (longint k = c.cycle - WINDOW; k <= c.cycle + WINDOW; k++) begin
      slot = int'(k % HIST);
      if (k < 0 || hist_cycle[slot] != k) continue;
      if (k == c.cycle) expect_now = hist[slot][c.index];
      if (c.index == V_STATUS) matched |= ~(hist[slot][c.index] ^ c.got);
      else if (hist[slot][c.index] == c.got) found = 1'b1;
    end
    if (c.index == V_STATUS) found = (matched == 32'hFFFF_FFFF);
    if (found && c.index != V_IRQ) count_edge(c);
    if (found) return;
    if (c.index == V_IRQ)
      ous_report::error(
          "irq", $sformatf(
          "irq %0d in cycle %0d, model %0d", c.got, c.cycle, expect_now));
    else
      ous_report::error("apb", $sformatf(
                        "read 0x%03h in cycle %0d: got 0x%08h, model 0x%08h",
                        c.addr,
                        c.cycle,
                        c.got,
                        expect_now
                        ));
  endfunction

  // Reads one cycle before and in the first cycle of a change tell the
  // exact update cycle apart from its neighbours
  function void count_edge(const ref late_check_t c);
    int here;
    int prior;
    int next_slot;
    here = int'(c.cycle % HIST);
    prior = int'((c.cycle + HIST - 1) % HIST);
    next_slot = int'((c.cycle + 1) % HIST);
    if (hist_cycle[prior] == c.cycle - 1 && hist[prior][c.index] != hist[here][c.index])
      first_reads[c.index]++;
    if (hist_cycle[next_slot] == c.cycle + 1 && hist[next_slot][c.index] != hist[here][c.index])
      last_reads[c.index]++;
  endfunction

  function void settle_due(bit flush);
    while (late.size() > 0 && (flush || late[0].cycle + WINDOW + 1 < now)) begin
      late_check_t c;
      c = late.pop_front();
      if (flush && c.cycle + WINDOW + 1 >= now) continue;
      settle(c);
    end
  endfunction

  // APB checks and effects of the cycle; returns 1 when a transfer completes
  function bit apb_cycle(const ref ous_cycle_t s, output bit [11:0] write_addr,
                         output bit [31:0] write_data, output bit [3:0] write_strb,
                         output bit write_due);
    bit expect_ready;
    bit is_zone;
    bit is_legal;
    bit [31:0] value;
    bit is_known;
    int vi;
    late_check_t c;
    write_due  = 1'b0;
    write_addr = '0;
    write_data = '0;
    write_strb = '0;
    if (s.psel !== 1'b1 || s.penable !== 1'b1) begin
      apb_cycles = 0;
      if (s.pready === 1'bx && s.psel === 1'b1)
        ous_report::error("apb", "PREADY unknown in a setup cycle");
      return 1'b0;
    end
    is_zone = (s.paddr >= OUS_ZONE_BASE);
    if (copying) expect_ready = 1'b0;
    else begin
      apb_cycles++;
      expect_ready = (apb_cycles >= ((is_zone && !s.pwrite && legal(s.paddr, 1'b0, 4'h0)) ? 2 : 1));
    end
    if (apb_crossed_reset && s.pready === 1'b0) begin
      apb_crossed_waits++;
      apb_cycles = 0;
      return 1'b0;
    end
    if (s.pready !== expect_ready && !(apb_crossed_reset && s.pready === 1'b1))
      ous_report::error("apb", $sformatf(
                        "PREADY %b, model %b (%s 0x%03h, copy %0d, access cycle %0d)",
                        s.pready,
                        expect_ready,
                        s.pwrite ? "write" : "read",
                        s.paddr,
                        copying,
                        apb_cycles
                        ));
    if (s.pready !== 1'b1) return 1'b0;
    apb_cycles = 0;
    if (apb_crossed_reset) apb_crossed++;
    apb_crossed_reset = 1'b0;
    apb_transfers++;
    is_legal = legal(s.paddr, s.pwrite, s.pstrb);
    last_xfer.write = s.pwrite;
    last_xfer.addr = s.paddr;
    last_xfer.wdata = s.pwdata;
    last_xfer.strb = s.pstrb;
    last_xfer.rdata = s.prdata;
    last_xfer.slverr = s.pslverr;
    last_xfer_valid = 1'b1;
    if (s.pslverr !== !is_legal)
      ous_report::error("apb", $sformatf(
                        "PSLVERR %b, model %b (%s 0x%03h strobes %h)",
                        s.pslverr,
                        !is_legal,
                        s.pwrite ? "write" : "read",
                        s.paddr,
                        s.pstrb
                        ));
    if (!s.pwrite) begin
      value = is_legal ? read_value(s.paddr, s.zone_sel, is_known) : 32'h0;
      if (!is_legal) is_known = 1'b1;
      vi = is_legal ? volatile_index(s.paddr) : -1;
      if ($isunknown(s.prdata)) begin
        if (is_known) ous_report::error("apb", $sformatf("PRDATA unknown at 0x%03h", s.paddr));
      end else if (vi >= 0) begin
        c.cycle = now;
        c.index = vi;
        c.got   = s.prdata;
        c.addr  = s.paddr;
        late.push_back(c);
      end else if (is_known && s.prdata !== value)
        ous_report::error("apb", $sformatf(
                          "read 0x%03h: got 0x%08h, model 0x%08h", s.paddr, s.prdata, value));
    end else if (is_legal) begin
      write_due  = 1'b1;
      write_addr = s.paddr;
      write_data = s.pwdata;
      write_strb = s.pstrb;
    end
    return 1'b1;
  endfunction

  // One cycle out of reset: returns the sector flags of the beat of this cycle
  function bit [OUS_SF_W-1:0] step(const ref ous_cycle_t s, output bit zone_err_event,
                                   output bit copy_done_event);
    bit [OUS_SF_W-1:0] sf;
    bit rise;
    bit gate;
    bit [3:0] zone_sel;
    bit start_copy;
    bit restart_copy;
    bit finish_copy;
    bit access_phase;
    bit write_due;
    bit [11:0] write_addr;
    bit [31:0] write_data;
    bit [3:0] write_strb;
    late_check_t c;

    gate = (s.rd_gate === 1'b1);
    zone_sel = s.zone_sel;
    apply_events();
    record(zone_sel);
    snapshot();

    // PREADY comes from a register, so it is still low in the first cycle
    // after reset
    if (first_after_reset && s.pready === 1'b1)
      ous_report::error("apb", "PREADY high in the first cycle after reset");
    first_after_reset = 1'b0;

    // Interrupt, registered from the previous cycle
    if (now > 0) begin
      c.cycle = now - 1;
      c.index = V_IRQ;
      c.got   = 32'(s.irq === 1'b1);
      c.addr  = '0;
      if (s.irq === 1'bx) ous_report::error("irq", "irq unknown");
      late.push_back(c);
    end

    void'(apb_cycle(s, write_addr, write_data, write_strb, write_due));
    access_phase = (s.psel === 1'b1 && s.penable === 1'b1);

    // Read gate
    sf = '0;
    zone_err_event = 1'b0;
    rise = gate && !gate_prev;
    if (rise) begin
      rises++;
      sector_zone = zone_sel;
      sf[OUS_SF_START] = 1'b1;
      if (stale_now(zone_sel) || copying || !staged_valid) begin
        sf[OUS_SF_END]  = 1'b1;
        sf[OUS_SF_ZERR] = 1'b1;
        zone_err_event  = 1'b1;
        zone_errors++;
      end else sf[OUS_SF_ACTIVE] = 1'b1;
    end else if (gate && open) sf[OUS_SF_ACTIVE] = 1'b1;
    else if (!gate && open) sf[OUS_SF_END] = 1'b1;

    // Zone of the sector, on every beat that carries a flag
    if (sf != '0) sf[OUS_SF_ZONE_LSB+:OUS_ZONE_W] = sector_zone;

    // Staging copy
    start_copy = !copying && !gate && stale_now(zone_sel) && lock_count == 0 && !access_phase;
    restart_copy = copying && (zone_sel != staged_zone);
    finish_copy = copying && !restart_copy && (copy_count + 1 == COPY_CYCLES);
    copy_done_event = finish_copy;

    // State updates at the edge
    gate_prev = gate;
    if (rise && !zone_err_event) begin
      open = 1'b1;
      lock_count = OUS_CAPTURE_LOCK;
    end else begin
      if (!gate) open = 1'b0;
      if (lock_count > 0) lock_count--;
    end
    if (debug && (start_copy || restart_copy || finish_copy || rise || write_due))
      $display(
          "SEQ cycle %0d: gate %b zone_sel %0d staged %0d stale %b copy %b/%0d lock %0d%s%s%s%s%s",
          now,
          gate,
          zone_sel,
          staged_zone,
          stale_flag,
          copying,
          copy_count,
          lock_count,
          start_copy ? " start" : "",
          restart_copy ? " restart" : "",
          finish_copy ? " finish" : "",
          rise ? (zone_err_event ? " rise-zerr" : " rise") : "",
          write_due ? $sformatf(
              " write %03h=%08h", write_addr, write_data
          ) : ""
      );
    if (start_copy || restart_copy) begin
      copying = 1'b1;
      copy_count = 0;
      staged_zone = zone_sel;
    end else if (finish_copy) begin
      copying = 1'b0;
      foreach (staging[w]) staging[w] = live_word(staged_zone, w);
      staged_valid = valid[staged_zone];
      stale_flag   = 1'b0;
      copies_done++;
    end else if (copying) copy_count++;

    // A pending snapshot is taken first, then a write replaces the request
    pending_taken = snap_pending && fse_end_now;
    if (pending_taken) begin
      take_snapshot();
      snap_pending = 1'b0;
    end
    if (write_due) apply_write(write_addr, write_data, write_strb);
    if (zone_err_event) status[OUS_ST_ZONE_ERR] = 1'b1;
    if (copy_done_event) status[OUS_ST_COPY_DONE] = 1'b1;
    return sf;
  endfunction

  function void snapshot();
    cfg_stage = staging;
    cfg_sync_pattern = sync_pattern;
    cfg_sync_ctrl = sync_ctrl;
    cfg_sync_window = sync_window;
    cfg_ta_ctrl = ta_ctrl;
    cfg_dropout_ctrl = dropout_ctrl;
  endfunction

  function void set_status(int bit_index);
    status[bit_index] = 1'b1;
  endfunction

  // Called once per cycle after every event of the cycle is applied
  function void end_cycle();
    now++;
    settle_due(1'b0);
  endfunction

  // Cycle in reset: registers cleared, history recorded
  function void reset_cycle(const ref ous_cycle_t s, input bit check_outputs);
    reset();
    apb_crossed_reset = (s.psel === 1'b1);
    first_after_reset = 1'b1;
    record(s.zone_sel);
    if (check_outputs && s.pready === 1'b1) ous_report::error("apb", "PREADY high in reset");
    if (check_outputs && s.irq === 1'b1) ous_report::error("irq", "irq high in reset");
    now++;
  endfunction

  function void final_check();
    settle_due(1'b1);
  endfunction
endclass
