// Lorentzian readback channel for the testbench
//
// Use:
//   ous_channel ch = new(seed);      // own generator, deterministic per seed
//   ch.reseed(sector_seed);          // optional, restarts the generator
//   ch.settle();                     // optional, forgets earlier sectors
//   ch.prepare();                    // optional, new knobs for idle beats too
//   void'(ch.randomize());           // optional, draws the sector scalars below
//   ch.snr_db = 16.0;                // or set any knob by hand
//   ch.start_sector(start_sample);   // builds bits, instants and defects
//   beat = ch.next_beat();           // 48-bit ADC beat, lane i in [6i+5:6i]
//
// next_beat() returns samples cur .. cur+7 (lane 0 oldest) and advances the
// absolute sample counter by 8; it runs before, inside and after a sector.
// start_sector() takes the absolute sample in which bit 0 of the sector
// begins, at a random fraction; start_sector_at() takes the exact instant.
// Either call may come at any time before that sample is produced.
// A sector is a 2T preamble (1100 repeating, preamble_bits long), the 32-bit
// sync mark sync_pattern sent MSB first, data_bits random bits, then idle.
//
// Accessors: num_bits(), get_bit(k) (0 or 1), get_instant(k) (absolute
// instant in ADC samples of the cell boundary where bit k begins),
// sync_last_bit() (index of the last bit of the mark), data_first_bit(),
// idle_level() (NRZ level ahead of bit 0, +1 or -1),
// samples_per_bit() (actual, after frequency and clock offsets), and
// step_code() (the nominal 2.22 zone step for osr_milli).
//
// Units: osr_milli is the nominal samples per bit times 1000 at the
// 2.667 GS/s ADC, pw50_centi is PW50/T times 100, freq_ppm the written
// frequency offset, clock_ppm the ADC clock offset, jitter_rms is in T and
// peak_lsb in ADC LSB before noise. Input SNR is the isolated-transition
// peak squared over the noise power in a bandwidth of half the baud rate.
// Speed modulation is sinusoidal with a relative
// amplitude of speed_mod (0.05 percent) and one period per speed_period_bits
// (4,096) bits, with a random start phase.
//
// With readers = 2 every beat is also built for a second reader, read with
// second_beat() after next_beat(). Reader r sees the track delayed by
// reader_offset[r] samples and scaled by reader_gain[r], with noise of its
// own. Asperities hit the readers that asperity_reader names (0 or 1, or 2
// for both), and dropouts, being on the medium, hit both.

class ous_channel;

  // Sector scalars, randomized once per sector
  rand int unsigned osr_milli;
  rand int unsigned pw50_centi;
  rand int freq_ppm;
  rand int clock_ppm;
  rand int dc_milli;
  rand int unsigned asperity_count;
  rand int unsigned dropout_count;

  constraint c_osr {osr_milli inside {[1250 : 3330]};}
  constraint c_pw50 {pw50_centi inside {[160 : 260]};}
  constraint c_freq {freq_ppm inside {[-2500 : 2500]};}
  constraint c_clock {clock_ppm inside {[-500 : 500]};}
  constraint c_dc {dc_milli inside {[-2000 : 2000]};}
  constraint c_asperity {
    asperity_count dist {
      0 := 8,
      1 := 1,
      2 := 1
    };
  }
  constraint c_dropout {
    dropout_count dist {
      0 := 8,
      1 := 1,
      2 := 1
    };
  }

  // Knobs set by hand
  real snr_db = 16.0;
  real peak_lsb = 16.0;
  real jitter_rms = 0.02;
  real speed_mod = 0.0005;
  real speed_period_bits = 4096.0;
  int unsigned preamble_bits = 128;
  int unsigned data_bits = 4096;
  bit [31:0] sync_pattern = 32'h5A3C_F00D;
  bit noise_en = 1'b1;
  real asperity_lsb_min = 15.0;
  real asperity_lsb_max = 30.0;
  int unsigned defect_beats_min = 4;
  int unsigned defect_beats_max = 24;
  real dropout_depth = 0.05;
  int unsigned readers = 1;
  real reader_offset[2] = '{0.0, 0.0};
  real reader_gain[2] = '{1.0, 1.0};
  int unsigned asperity_reader = 0;

  localparam real PI = 3.14159265358979323846;
  localparam int LANES = 8;
  localparam int ADC_W = 6;
  localparam int CODE_MAX = (1 << (ADC_W - 1)) - 1;
  localparam int CODE_MIN = -(1 << (ADC_W - 1));

  // Lorentzian tails are cut at this many PW50 on either side
  localparam real TAIL_PW50 = 16.0;

  // Transitions are kept this many samples longer, for a delayed reader
  localparam real OFFSET_MARGIN = 8.0;

  // Generator state
  local longint unsigned state;
  local bit gauss_ready;
  local real gauss_next;

  // The second reader draws its noise from a generator of its own, so the
  // first reader's samples are the same whatever the reader count
  local longint unsigned state_second;
  local bit gauss_ready_second;
  local real gauss_next_second;
  local logic [47:0] beat_second;

  // Sector record
  local bit bits[];
  local real instant[];
  local int unsigned sync_last;
  local real spb;
  local real pw50_samples;
  local real noise_sigma;
  local longint start_sample;

  // Transitions in time order, older ones kept while their tails matter
  local real trans_time[$];
  local real trans_amp[$];
  local int level;
  local int level_before;

  // Defect events in absolute samples
  local longint asperity_start[$];
  local longint asperity_len[$];
  local real asperity_amp[$];
  local longint dropout_start[$];
  local longint dropout_len[$];

  local longint cur;

  function new(longint unsigned seed = 1);
    reseed(seed);
    gauss_next = 0.0;
    gauss_next_second = 0.0;
    beat_second = '0;
    level = -1;
    level_before = -1;
    cur = 0;
    osr_milli = 2000;
    pw50_centi = 200;
    freq_ppm = 0;
    clock_ppm = 0;
    dc_milli = 0;
    asperity_count = 0;
    dropout_count = 0;
    spb = 2.0;
    pw50_samples = 4.0;
    noise_sigma = 0.0;
    start_sample = 0;
    sync_last = 0;
  endfunction

  // Forget earlier sectors, as after a long erased gap at level -1
  function void settle();
    trans_time.delete();
    trans_amp.delete();
    level = -1;
  endfunction

  // Restart the generator, so that one sector can be replayed alone
  function void reseed(longint unsigned seed);
    state = seed ^ 64'h6A09_E667_F3BC_C908;
    gauss_ready = 1'b0;
    state_second = seed ^ 64'hBB67_AE85_84CA_A73B;
    gauss_ready_second = 1'b0;
  endfunction

  // splitmix64
  function longint unsigned next_u64();
    longint unsigned z;
    state = state + 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Uniform in (0, 1)
  function real uniform();
    longint unsigned top;
    top = next_u64() >> 11;
    return (real'(top) + 0.5) / 9007199254740992.0;
  endfunction

  function int unsigned uniform_int(int unsigned low, int unsigned high);
    longint unsigned count;
    if (high <= low) return low;
    count = 64'(high) - 64'(low) + 64'd1;
    return low + int'(next_u64() % count);
  endfunction

  // Box-Muller, second value kept for the next call
  function real gauss();
    real radius;
    real angle;
    if (gauss_ready) begin
      gauss_ready = 1'b0;
      return gauss_next;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 2.0 * PI * uniform();
    gauss_next = radius * $sin(angle);
    gauss_ready = 1'b1;
    return radius * $cos(angle);
  endfunction

  // Gaussian of the second reader, splitmix64 and Box-Muller on its own state
  function real gauss_second();
    longint unsigned z;
    real u[2];
    if (gauss_ready_second) begin
      gauss_ready_second = 1'b0;
      return gauss_next_second;
    end
    for (int k = 0; k < 2; k++) begin
      state_second = state_second + 64'h9E37_79B9_7F4A_7C15;
      z = state_second;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      z = z ^ (z >> 31);
      u[k] = (real'(z >> 11) + 0.5) / 9007199254740992.0;
    end
    gauss_next_second = $sqrt(-2.0 * $ln(u[0])) * $sin(2.0 * PI * u[1]);
    gauss_ready_second = 1'b1;
    return $sqrt(-2.0 * $ln(u[0])) * $cos(2.0 * PI * u[1]);
  endfunction

  function real osr();
    return real'(osr_milli) / 1000.0;
  endfunction

  function real samples_per_bit();
    return spb;
  endfunction

  function bit [23:0] step_code();
    return 24'($rtoi(real'(osr_milli) * 4194.304 + 0.5));
  endfunction

  function int unsigned num_bits();
    return bits.size();
  endfunction

  function bit get_bit(int unsigned k);
    return bits[k];
  endfunction

  function real get_instant(int unsigned k);
    return instant[k];
  endfunction

  function int unsigned sync_last_bit();
    return sync_last;
  endfunction

  function int unsigned data_first_bit();
    return sync_last + 1;
  endfunction

  // NRZ level (+1 or -1) ahead of bit 0
  function int idle_level();
    return level_before;
  endfunction

  function longint sector_start();
    return start_sample;
  endfunction

  function longint sample_count();
    return cur;
  endfunction

  function real noise_rms();
    return noise_sigma;
  endfunction

  // Rate, pulse width and noise level from the knobs, also for idle beats
  function void prepare();
    spb = osr() * (1.0 + real'(clock_ppm) * 1.0e-6) / (1.0 + real'(freq_ppm) * 1.0e-6);
    pw50_samples = spb * real'(pw50_centi) / 100.0;

    // Noise per ADC sample: peak^2/SNR in fb/2, scaled to fs/2
    noise_sigma = noise_en ? peak_lsb * $sqrt(spb / $pow(10.0, snr_db / 10.0)) : 0.0;
  endfunction

  function void start_sector(longint first_sample);
    start_sector_at(real'(first_sample) + uniform());
  endfunction

  // Same, with the cell boundary of bit 0 at an exact instant
  function void start_sector_at(real first_instant);
    longint first_sample;
    int unsigned total;
    int unsigned k;
    int unsigned n;
    int previous;
    int this_level;
    real period;
    real phase0;
    real sweep;
    real t;
    longint span;
    longint lo;
    longint hi;

    first_sample = longint'($rtoi($floor(first_instant)));
    start_sample = first_sample;
    prepare();

    // Bit pattern
    total = preamble_bits + 32 + data_bits;
    bits = new[total];
    instant = new[total];
    for (k = 0; k < preamble_bits; k++) bits[k] = ((k % 4) < 2);
    for (k = 0; k < 32; k++) bits[preamble_bits+k] = sync_pattern[31-k];
    for (k = preamble_bits + 32; k < total; k++) bits[k] = next_u64() >= 64'h8000_0000_0000_0000;
    sync_last = preamble_bits + 31;

    // Cell boundaries with speed modulation
    period = spb;
    phase0 = 2.0 * PI * uniform();
    sweep = speed_mod * speed_period_bits / (2.0 * PI);
    t = first_instant;
    for (k = 0; k < total; k++) begin
      instant[k] = t + period * (real'(k) + sweep * ($sin(2.0 * PI * real'(k) / speed_period_bits +
                                                          phase0) - $sin(phase0)));
    end

    // Drop transitions whose tails no longer reach the output
    while (trans_time.size() > 0 &&
           trans_time[0] < real'(cur) - TAIL_PW50 * pw50_samples - OFFSET_MARGIN) begin
      void'(trans_time.pop_front());
      void'(trans_amp.pop_front());
    end
    while (trans_time.size() > 0 && trans_time[$] >= real'(first_sample)) begin
      void'(trans_time.pop_back());
      void'(trans_amp.pop_back());
    end

    // Transitions with jitter
    level_before = level;
    previous = level;
    for (k = 0; k < total; k++) begin
      this_level = bits[k] ? 1 : -1;
      if (this_level != previous) begin
        trans_time.push_back(instant[k] + jitter_rms * spb * gauss());
        trans_amp.push_back(0.5 * real'(this_level - previous));
      end
      previous = this_level;
    end
    level = previous;

    // Asperities and dropouts inside the sector
    asperity_start.delete();
    asperity_len.delete();
    asperity_amp.delete();
    dropout_start.delete();
    dropout_len.delete();
    lo   = longint'($rtoi(instant[0]));
    hi   = longint'($rtoi(instant[total-1]));
    span = hi - lo;
    for (n = 0; n < asperity_count; n++) begin
      asperity_start.push_back(lo + longint'($rtoi(uniform() * real'(span))));
      asperity_len.push_back(longint'(LANES * uniform_int(defect_beats_min, defect_beats_max)));
      asperity_amp.push_back(asperity_lsb_min + (asperity_lsb_max - asperity_lsb_min) * uniform());
    end
    for (n = 0; n < dropout_count; n++) begin
      dropout_start.push_back(lo + longint'($rtoi(uniform() * real'(span))));
      dropout_len.push_back(longint'(LANES * uniform_int(defect_beats_min, defect_beats_max)));
    end
  endfunction

  // Noiseless readback at instant t, before defects
  function real readback(real t);
    real sum;
    real x;
    int  j;
    sum = 0.0;
    for (j = 0; j < trans_time.size(); j++) begin
      x = 2.0 * (t - trans_time[j]) / pw50_samples;
      if (x < -2.0 * TAIL_PW50) break;
      if (x <= 2.0 * TAIL_PW50) sum += trans_amp[j] / (1.0 + x * x);
    end
    return sum;
  endfunction

  function real defect_gain(longint n);
    real gain;
    longint d;
    int e;
    gain = 1.0;
    for (e = 0; e < dropout_start.size(); e++) begin
      d = n - dropout_start[e];
      if (d >= 0 && d < dropout_len[e]) gain = dropout_depth;
    end
    return gain;
  endfunction

  // Fast rise, exponential decay, ended after its length
  function real asperity_level(longint n, int reader = 0);
    real sum;
    real age;
    longint d;
    int e;
    sum = 0.0;
    if (asperity_reader != 2 && int'(asperity_reader) != reader) return 0.0;
    for (e = 0; e < asperity_start.size(); e++) begin
      d = n - asperity_start[e];
      if (d >= 0 && d < asperity_len[e]) begin
        age = real'(d);
        sum += asperity_amp[e] * (1.0 - $exp(
            -age / 2.0
        )) * $exp(
            -3.0 * age / real'(asperity_len[e])
        );
      end
    end
    return sum;
  endfunction

  function int quantize(real x);
    real r;
    r = $floor(x + 0.5);
    if (r > real'(CODE_MAX)) return CODE_MAX;
    if (r < real'(CODE_MIN)) return CODE_MIN;
    return int'(r);
  endfunction

  // Sample n of the second reader, before quantization
  function real second_value(longint n);
    real x;
    x = peak_lsb * reader_gain[1] * readback(real'(n) - reader_offset[1]) * defect_gain(n);
    x += asperity_level(n, 1) + real'(dc_milli) / 1000.0;
    if (noise_sigma > 0.0) x += noise_sigma * gauss_second();
    return x;
  endfunction

  function int next_sample();
    real x;
    while (trans_time.size() > 0 &&
           trans_time[0] < real'(cur) - TAIL_PW50 * pw50_samples - OFFSET_MARGIN) begin
      void'(trans_time.pop_front());
      void'(trans_amp.pop_front());
    end
    if (readers > 1) begin
      x = peak_lsb * reader_gain[0] * readback(real'(cur) - reader_offset[0]) * defect_gain(cur);
    end else begin
      x = peak_lsb * readback(real'(cur)) * defect_gain(cur);
    end
    x += asperity_level(cur) + real'(dc_milli) / 1000.0;
    if (noise_sigma > 0.0) x += noise_sigma * gauss();
    if (readers > 1) beat_second[6*(cur%LANES)+:6] = 6'(quantize(second_value(cur)));
    cur++;
    return quantize(x);
  endfunction

  function logic [47:0] next_beat();
    logic [47:0] beat;
    for (int i = 0; i < LANES; i++) beat[6*i+:6] = 6'(next_sample());
    return beat;
  endfunction

  // Second reader's beat of the last next_beat(), zero with one reader
  function logic [47:0] second_beat();
    return (readers > 1) ? beat_second : 48'h0;
  endfunction

endclass
