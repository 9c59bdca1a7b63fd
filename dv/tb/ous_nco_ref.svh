// Open-loop NCO for baud counts

// Margin the open-loop reference keeps its phase below 8 - T, 2^-6 sample
localparam longint OUS_PHASE_GUARD = 64'h10000;

class ous_nco_ref;
  localparam longint EIGHT = longint'(8) << OUS_FRAC_W;

  longint phase;
  longint step;
  longint carry;
  int bauds;
  int sector_bauds[$];
  longint start_phase[$];
  int last_count;

  function new();
    reset();
  endfunction

  function void reset();
    phase = 0;
    step = 0;
    carry = 0;
    bauds = 0;
    last_count = 0;
    sector_bauds.delete();
    start_phase.delete();
  endfunction

  // Phase of the beat `ahead` beats after the last one stepped, gate low
  function longint predict_phase(int ahead);
    ous_nco_ref probe;
    probe = new();
    probe.phase = phase;
    probe.step = step;
    probe.carry = carry;
    for (int k = 0; k < ahead; k++) probe.beat('0, '0);
    return probe.phase;
  endfunction

  function void beat(bit [OUS_SF_W-1:0] sf, bit [23:0] zone_step);
    longint t;
    longint q;
    longint v;
    longint u;
    longint p_next;
    int n;
    bit load;
    load = sf[OUS_SF_START] && !sf[OUS_SF_ZERR];
    if (load) start_phase.push_back(phase);
    t = load ? longint'(zone_step) : step;
    n = 0;
    for (int j = 0; j < OUS_LANES; j++) if (phase + j * t < EIGHT) n++;
    q = phase + n * t - EIGHT;
    v = q + (load ? 0 : carry);
    u = EIGHT - t - longint'(OUS_PHASE_GUARD);
    p_next = (v < 0) ? 0 : v;
    if (p_next > u) p_next = u;
    carry = v - p_next;
    if (carry > (longint'(1) << 25) - 1) carry = (longint'(1) << 25) - 1;
    if (carry < -(longint'(1) << 25)) carry = -(longint'(1) << 25);
    phase = p_next;
    if (load) step = zone_step;
    last_count = sf[OUS_SF_ACTIVE] ? n : 0;
    if (sf[OUS_SF_START]) bauds = 0;
    bauds += last_count;
    if (sf[OUS_SF_END]) sector_bauds.push_back(bauds);
  endfunction
endclass
