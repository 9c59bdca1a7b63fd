// Packer and output FIFO model

class ous_pck_model;

  localparam int PEND_MAX = (1 << OUS_PEND_W) - 1;

  // Residue of the sector being packed
  bit [7:0] res_sample[$];
  bit res_bit[$];

  // Sector state
  int sector;
  bit sector_open;
  bit dropping;
  bit dropped;
  int bauds;

  // FIFO and pending closes; reads follow the handshakes seen at the port
  ous_beat_t fifo[$];
  int pending;
  bit [3:0] pending_zone[$];

  // Bus of the previous cycle, decided in this one
  ous_bus_t bus_q;
  bit bus_q_valid;

  // Events of the last step, for the register model
  bit ev_tlast;
  bit ev_overflow;
  bit ev_close_lost;
  bit ev_info;
  bit [21:0] info;

  // Counts
  int closes_pending_total;
  int max_level;
  int close_lost;
  int sector_total;
  int dropped_behind_close;
  int due_after_pending;
  bit held_by_pending;

  function new();
    closes_pending_total = 0;
    max_level = 0;
    close_lost = 0;
    sector_total = 0;
    dropped_behind_close = 0;
    due_after_pending = 0;
    reset();
  endfunction

  function void reset();
    res_sample.delete();
    res_bit.delete();
    fifo.delete();
    pending = 0;
    pending_zone.delete();
    sector_open = 1'b0;
    dropping = 1'b0;
    dropped = 1'b0;
    held_by_pending = 1'b0;
    bauds = 0;
    bus_q_valid = 1'b0;
    clear_events();
  endfunction

  function void clear_events();
    ev_tlast = 1'b0;
    ev_overflow = 1'b0;
    ev_close_lost = 1'b0;
    ev_info = 1'b0;
  endfunction

  function int level();
    return fifo.size();
  endfunction

  function ous_beat_t make_beat(int count, bit last, bit bad, bit [3:0] zone);
    ous_beat_t b;
    b.tdata  = '0;
    b.tuser  = '0;
    b.tkeep  = '0;
    b.tlast  = last;
    b.tdest  = zone;
    b.sector = sector;
    for (int i = 0; i < count; i++) begin
      b.tdata[8*i+:8] = res_sample.pop_front();
      b.tuser[i] = res_bit.pop_front();
      b.tkeep[i] = 1'b1;
    end
    b.tuser[8] = last && bad;
    return b;
  endfunction

  function ous_beat_t empty_close(int sector_number, bit [3:0] zone);
    ous_beat_t b;
    b.tdata  = '0;
    b.tuser  = 9'h100;
    b.tkeep  = '0;
    b.tlast  = 1'b1;
    b.tdest  = zone;
    b.sector = sector_number;
    return b;
  endfunction

  function void push(ous_beat_t b);
    fifo.push_back(b);
    if (b.tlast) ev_tlast = 1'b1;
  endfunction

  // One cycle: decide the bus of the previous cycle, then take this one
  function void step(const ref ous_bus_t bus, input int level_start);
    bit full;
    bit room;
    int pend_start;
    int added;
    bit wrote;
    bit bad;
    ous_beat_t b;
    ous_bus_t in;
    bit [3:0] zone;

    clear_events();
    full = (level_start >= OUS_FIFO_DEPTH);
    room = !full;
    pend_start = pending;
    added = 0;
    wrote = 1'b0;

    if (bus_q_valid) begin
      in = bus_q;
      zone = in.sf[OUS_SF_ZONE_LSB+:OUS_ZONE_W];

      // Sector start
      if (in.sf[OUS_SF_START]) begin
        sector_total++;
        sector = sector_total;
        sector_open = 1'b1;
        dropping = 1'b0;
        dropped = 1'b0;
        held_by_pending = 1'b0;
        bauds = 0;
        res_sample.delete();
        res_bit.delete();
      end

      // Samples and a due beat
      if (in.sf[OUS_SF_ACTIVE]) begin
        for (int j = 0; j < in.cnt; j++) begin
          res_sample.push_back(in.sample[j]);
          res_bit.push_back(in.bits[j]);
        end
        bauds += in.cnt;
        if (res_sample.size() >= OUS_LANES) begin
          b = make_beat(OUS_LANES, 1'b0, 1'b0, zone);
          if (pend_start == 0 && held_by_pending) due_after_pending++;
          if (pend_start > 0 || dropping) begin
            dropped  = 1'b1;
            dropping = 1'b1;
            if (pend_start > 0) begin
              dropped_behind_close++;
              held_by_pending = 1'b1;
            end
          end else if (full) begin
            dropped = 1'b1;
            dropping = 1'b1;
            ev_overflow = 1'b1;
          end else begin
            push(b);
            wrote = 1'b1;
          end
        end
      end

      // Close
      if (in.sf[OUS_SF_END] && sector_open) begin
        bad = in.sf[OUS_SF_ZERR] || in.sync_miss || in.acq_fail || dropped;
        if (pend_start > 0 || dropping || full) begin
          if (!(pend_start > 0 || dropping)) begin
            ev_overflow = 1'b1;
          end
          dropped = 1'b1;
          bad = 1'b1;
          added = 1;
          res_sample.delete();
          res_bit.delete();
        end else begin
          b = make_beat(res_sample.size(), 1'b1, bad, zone);
          push(b);
          wrote = 1'b1;
        end
        info = '0;
        info[OUS_SI_BAUDS_LSB+:16] = 16'(bauds);
        info[OUS_SI_BAD] = bad;
        info[OUS_SI_SYNC_FOUND] = in.sync_found;
        info[OUS_SI_SYNC_MISS] = in.sync_miss;
        info[OUS_SI_ACQ_FAIL] = in.acq_fail;
        info[OUS_SI_ZONE_ERR] = in.sf[OUS_SF_ZERR];
        info[OUS_SI_OVERFLOW] = dropped;
        ev_info = 1'b1;
        sector_open = 1'b0;
      end
    end

    // Oldest pending close, when nothing else is written
    if (pend_start > 0 && room && !wrote) begin
      push(empty_close(0, pending_zone.pop_front()));
      pending--;
    end
    if (added > 0) begin
      closes_pending_total++;
      if (pending + added > PEND_MAX) begin
        ev_close_lost = 1'b1;
        close_lost++;
      end else begin
        pending += added;
        pending_zone.push_back(zone);
      end
    end
    if (fifo.size() > max_level) max_level = fifo.size();

    bus_q = bus;
    bus_q_valid = 1'b1;
  endfunction

  // A transfer seen at the port takes the oldest beat
  function bit pop(output ous_beat_t b);
    if (fifo.size() == 0) return 1'b0;
    b = fifo.pop_front();
    return 1'b1;
  endfunction
endclass
