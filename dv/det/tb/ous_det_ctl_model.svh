// Register file, profile banks and active sets, cycle by cycle

// A register change that becomes visible at the end of a later cycle
class ous_det_event;
  typedef enum int {
    SET_STATUS_BITS,
    SECTOR_WRITTEN,
    SET_TAKEN,
    COPY_DONE
  } kind_e;

  longint apply_cycle;
  kind_e kind;
  bit [OUS_DET_ST_W-1:0] bits;
  int set_index;
  bit share;
  ous_det_sector sector;
endclass

class ous_det_ctl_model;
  localparam int COPY_LAST = OUS_DET_LOAD_CYCLES;

  // Registers as a read sees them
  bit [OUS_DET_ST_W-1:0] status;
  bit [OUS_DET_ST_W-1:0] irq_en;
  bit [OUS_DET_PROFILES-1:0] active;
  bit [OUS_DET_PROFILES-1:0] valid;
  bit [31:0] sector_info;
  bit [OUS_DET_SAT_CNT_W-1:0] sat_count;
  bit [OUS_DET_COUNT_W-1:0] sector_count;
  bit [OUS_DET_PROF_W-1:0] set_prof[OUS_DET_SETS];
  bit set_loaded[OUS_DET_SETS];
  bit set_loading[OUS_DET_SETS];
  int set_count[OUS_DET_SETS];

  // Decision state of the active sets, ahead of the visible fields
  bit set_holds[OUS_DET_SETS];
  bit [OUS_DET_PROF_W-1:0] decision_prof[OUS_DET_SETS];
  longint copy_start[OUS_DET_SETS];
  bit set_fresh[OUS_DET_SETS];
  int set_users[OUS_DET_SETS];
  ous_det_profile set_content[OUS_DET_SETS];
  int last_set;

  // Profile RAM: two banks, unknown until written
  bit [31:0] bank[2][OUS_DET_PROFILES][OUS_DET_PROF_STRIDE_WORDS];
  bit known[2][OUS_DET_PROFILES][OUS_DET_PROF_STRIDE_WORDS];

  ous_det_event pending[$];
  longint copy_first[$];
  int copies;
  int shares;
  int zero_sectors;
  int commits;

  function new();
    foreach (known[b, p, w]) known[b][p][w] = 1'b0;
    reset();
  endfunction

  function void reset();
    status = '0;
    irq_en = '0;
    active = '0;
    valid = '0;
    sector_info = '0;
    sat_count = '0;
    sector_count = '0;
    for (int i = 0; i < OUS_DET_SETS; i++) begin
      set_prof[i] = '0;
      set_loaded[i] = 1'b0;
      set_loading[i] = 1'b0;
      set_count[i] = 0;
      set_holds[i] = 1'b0;
      set_fresh[i] = 1'b0;
      set_users[i] = 0;
      set_content[i] = null;
      decision_prof[i] = '0;
      copy_start[i] = 0;
    end
    last_set = OUS_DET_SETS - 1;
    pending.delete();
    copy_first.delete();
  endfunction

  // A copy runs from the cycle after its take for OUS_DET_LOAD_CYCLES cycles
  function bit copy_overlaps(longint first, longint last);
    foreach (copy_first[k])
    if (copy_first[k] <= last && copy_first[k] + COPY_LAST - 1 >= first) return 1'b1;
    return 1'b0;
  endfunction

  // Completion cycle of an access that could complete in `nominal`: an
  // access that meets a copy completes in the cycle after it
  function longint apb_due(longint nominal);
    longint due;
    bit moved;
    due = nominal;
    do begin
      moved = 1'b0;
      foreach (copy_first[k])
      if (due >= copy_first[k] && due <= copy_first[k] + COPY_LAST - 1) begin
        due   = copy_first[k] + COPY_LAST;
        moved = 1'b1;
      end
    end while (moved);
    return due;
  endfunction

  function bit irq_level();
    return |(status & irq_en);
  endfunction

  function bit [31:0] set_status();
    bit [31:0] v;
    v = '0;
    for (int i = 0; i < OUS_DET_SETS; i++) begin
      v[16*i+OUS_DET_SS_PROF_LSB+:OUS_DET_PROF_W] = set_prof[i];
      v[16*i+OUS_DET_SS_LOADED] = set_loaded[i];
      v[16*i+OUS_DET_SS_LOADING] = set_loading[i];
      v[16*i+OUS_DET_SS_COUNT_LSB+:OUS_DET_SET_CNT_W] = set_count[i];
    end
    return v;
  endfunction

  function bit table_address(bit [11:0] addr, output int p, output int w);
    p = (addr - OUS_DET_PROF_BASE) / (4 * OUS_DET_PROF_STRIDE_WORDS);
    w = ((addr - OUS_DET_PROF_BASE) / 4) % OUS_DET_PROF_STRIDE_WORDS;
    return addr >= OUS_DET_PROF_BASE && addr[1:0] == 2'b00 && w < OUS_DET_PROF_WORDS;
  endfunction

  // Read answer; `check_data` is 0 for a profile word never written
  function void read(bit [11:0] addr, output bit [31:0] data, output bit slverr,
                     output bit check_data);
    int p;
    int w;
    data = '0;
    slverr = 1'b0;
    check_data = 1'b1;
    if (addr >= OUS_DET_PROF_BASE) begin
      if (table_address(addr, p, w)) begin
        data = bank[!active[p]][p][w];
        check_data = known[!active[p]][p][w];
      end else slverr = 1'b1;
      return;
    end
    case (addr)
      OUS_DET_REG_ID: data = OUS_DET_ID_VALUE;
      OUS_DET_REG_CONFIG: begin
        data[OUS_DET_CFG_ENGINES_LSB+:4] = OUS_DET_ENGINES;
        data[OUS_DET_CFG_WIN_LSB+:8] = OUS_DET_WIN_BEATS;
        data[OUS_DET_CFG_WARM_LSB+:8] = OUS_DET_WARM;
      end
      OUS_DET_REG_STATUS: data = status;
      OUS_DET_REG_IRQ_EN: data = irq_en;
      OUS_DET_REG_PROF_COMMIT: data = '0;
      OUS_DET_REG_PROF_ACTIVE: data = active;
      OUS_DET_REG_PROF_VALID: data = valid;
      OUS_DET_REG_PROF_INVAL: data = '0;
      OUS_DET_REG_SET_STATUS: data = set_status();
      OUS_DET_REG_SECTOR_INFO: data = sector_info;
      OUS_DET_REG_SAT_COUNT: data = sat_count;
      OUS_DET_REG_SECTOR_COUNT: data = sector_count;
      default: slverr = 1'b1;
    endcase
  endfunction

  function bit write_error(bit [11:0] addr, bit [3:0] strb);
    int p;
    int w;
    if (addr >= OUS_DET_PROF_BASE) return !table_address(addr, p, w) || strb != 4'hF;
    case (addr)
      OUS_DET_REG_STATUS, OUS_DET_REG_IRQ_EN, OUS_DET_REG_PROF_COMMIT, OUS_DET_REG_PROF_INVAL:
      return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  // Write at the end of the cycle `now`; events of the same cycle that set
  // STATUS bits come after it
  function void write(longint now, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] mask;
    int p;
    int w;
    if (write_error(addr, strb)) return;
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
    data &= mask;
    if (addr >= OUS_DET_PROF_BASE) begin
      void'(table_address(addr, p, w));
      bank[!active[p]][p][w]  = data;
      known[!active[p]][p][w] = 1'b1;
      return;
    end
    case (addr)
      OUS_DET_REG_STATUS: status &= ~data[OUS_DET_ST_W-1:0];
      OUS_DET_REG_IRQ_EN: irq_en = (irq_en & ~mask[OUS_DET_ST_W-1:0]) | data[OUS_DET_ST_W-1:0];
      OUS_DET_REG_PROF_COMMIT:
      if (strb[0]) begin
        p = data[OUS_DET_PROF_W-1:0];
        active[p] = !active[p];
        valid[p] = 1'b1;
        commits++;
        // A copy taken in this cycle starts in the next and reads the new bank
        for (int i = 0; i < OUS_DET_SETS; i++)
        if (set_holds[i] && decision_prof[i] == p && copy_start[i] <= now) set_fresh[i] = 1'b0;
      end
      OUS_DET_REG_PROF_INVAL: valid &= ~data[OUS_DET_PROFILES-1:0];
      default: ;
    endcase
  endfunction

  function ous_det_profile live_profile(int p, output bit complete);
    ous_det_profile profile;
    profile  = new();
    complete = 1'b1;
    for (int w = 0; w < OUS_DET_PROF_WORDS; w++) begin
      profile.words[w] = bank[active[p]][p][w];
      if (!known[active[p]][p][w]) complete = 1'b0;
    end
    profile.unpack();
    return profile;
  endfunction

  // Whether a first beat on profile p could issue now
  function bit grant(int p);
    if (!valid[p]) return 1'b1;
    for (int i = 0; i < OUS_DET_SETS; i++)
    if (set_holds[i] && set_fresh[i] && decision_prof[i] == p) return 1'b1;
    return set_users[OUS_DET_SETS-1-last_set] == 0;
  endfunction

  // A sector's first beat issues in cycle `now`, before any write of that
  // cycle. The sector learns its set and profile; a copy reads the bank
  // after the cycle's writes, in finish_take.
  function void take(longint now, ous_det_sector sector);
    int p;
    p = sector.profile_index;
    sector.zero = !valid[p];
    sector.set_use = 1'b0;
    if (sector.zero) begin
      schedule_status(now + 1, 1 << OUS_DET_ST_PROF_ERR);
      zero_sectors++;
      return;
    end
    sector.set_use = 1'b1;
    for (int i = 0; i < OUS_DET_SETS; i++)
    if (set_holds[i] && set_fresh[i] && decision_prof[i] == p) begin
      sector.set_index = i;
      sector.profile   = set_content[i];
      set_users[i]++;
      last_set = i;
      shares++;
      schedule_set(now + 1, i, 1'b1, sector);
      return;
    end
    sector.set_index = OUS_DET_SETS - 1 - last_set;
    if (set_users[sector.set_index] != 0)
      ous_det_report::error("ctl_model", $sformatf(
                            "profile %0d took set %0d while %0d sectors still use it",
                            p,
                            sector.set_index,
                            set_users[sector.set_index]
                            ));
    last_set = sector.set_index;
    set_holds[last_set] = 1'b1;
    set_fresh[last_set] = 1'b1;
    set_users[last_set]++;
    copy_start[last_set] = now + 1;
    decision_prof[last_set] = p;
    copies++;
    copy_first.push_back(now + 1);
    if (copy_first.size() > 8) void'(copy_first.pop_front());
    schedule_set(now + 1, last_set, 1'b0, sector);
    begin
      ous_det_event e;
      e = new();
      e.apply_cycle = now + COPY_LAST + 1;
      e.kind = ous_det_event::COPY_DONE;
      e.set_index = last_set;
      pending.push_back(e);
    end
  endfunction

  function void finish_take(ous_det_sector sector, output bit complete);
    complete = 1'b1;
    if (sector.zero || sector.profile != null) return;
    sector.profile = live_profile(sector.profile_index, complete);
    set_content[sector.set_index] = sector.profile;
  endfunction

  function void schedule_status(longint cycle, bit [OUS_DET_ST_W-1:0] bits);
    ous_det_event e;
    e = new();
    e.apply_cycle = cycle;
    e.kind = ous_det_event::SET_STATUS_BITS;
    e.bits = bits;
    pending.push_back(e);
  endfunction

  function void schedule_set(longint cycle, int set_index, bit share, ous_det_sector sector);
    ous_det_event e;
    e = new();
    e.apply_cycle = cycle;
    e.kind = ous_det_event::SET_TAKEN;
    e.set_index = set_index;
    e.share = share;
    e.sector = sector;
    pending.push_back(e);
  endfunction

  // TLAST beat of `sector` written into the output FIFO in cycle `now`
  function void sector_written(longint now, ous_det_sector sector);
    ous_det_event e;
    if (sector.set_use) set_users[sector.set_index]--;
    e = new();
    e.apply_cycle = now + 1;
    e.kind = ous_det_event::SECTOR_WRITTEN;
    e.sector = sector;
    pending.push_back(e);
  endfunction

  // Events due at the end of cycle `now`
  function void end_cycle(longint now);
    ous_det_event keep[$];
    foreach (pending[k]) begin
      ous_det_event e;
      e = pending[k];
      if (e.apply_cycle != now) begin
        keep.push_back(e);
        continue;
      end
      case (e.kind)
        ous_det_event::SET_STATUS_BITS: status |= e.bits;
        ous_det_event::SET_TAKEN: begin
          set_count[e.set_index]++;
          if (!e.share) begin
            set_prof[e.set_index] = e.sector.profile_index;
            set_loaded[e.set_index] = 1'b0;
            set_loading[e.set_index] = 1'b1;
          end
        end
        ous_det_event::COPY_DONE: begin
          set_loaded[e.set_index] = 1'b1;
          set_loading[e.set_index] = 1'b0;
          status[OUS_DET_ST_LOAD_DONE] = 1'b1;
        end
        ous_det_event::SECTOR_WRITTEN: begin
          status[OUS_DET_ST_SECTOR_DONE] = 1'b1;
          if (e.sector.saturated > 0) status[OUS_DET_ST_LLR_SAT] = 1'b1;
          sector_count++;
          sector_info = e.sector.info;
          sat_count   = e.sector.sat_count;
          if (e.sector.set_use) set_count[e.sector.set_index]--;
        end
        default: ;
      endcase
    end
    pending = keep;
  endfunction
endclass
