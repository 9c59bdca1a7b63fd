// Random sectors and profiles

// One input beat or a run of idle cycles, as the stream source takes them
class ous_det_stream_item;
  bit gap;
  int cycles;
  ous_det_beat beat;
endclass

// Partial-response readback: three target taps and white noise
class ous_det_channel;
  int h0;
  int h1;
  int h2;
  int noise;

  function new(int h0 = 24, int h1 = 16, int h2 = 6, int noise = 6);
    this.h0 = h0;
    this.h1 = h1;
    this.h2 = h2;
    this.noise = noise;
  endfunction

  function int level(bit a);
    return a ? 1 : -1;
  endfunction

  // Noise-free sample of the last three bits, newest first
  function int ideal(bit a0, bit a1, bit a2);
    return h0 * level(a0) + h1 * level(a1) + h2 * level(a2);
  endfunction

  function int clip(int value);
    if (value > 127) return 127;
    if (value < -128) return -128;
    return value;
  endfunction

  function void samples(int count, ref int z[$]);
    bit bits[$];
    z.delete();
    for (int k = 0; k < count + 2; k++) bits.push_back($urandom_range(1));
    for (int k = 2; k < count + 2; k++) begin
      int n;
      n = (noise == 0) ? 0 : $urandom_range(2 * noise) - noise;
      z.push_back(clip(ideal(bits[k], bits[k-1], bits[k-2]) + n));
    end
  endfunction
endclass

class ous_det_sector_item;
  typedef enum int {
    EMPTY,
    ONE,
    ODD,
    NEAR_WIN,
    NEAR_TWO,
    LONG,
    ANY
  } shape_e;

  rand shape_e shape;
  rand int unsigned bauds;
  rand bit [OUS_DET_TDEST_W-1:0] dest;
  rand bit in_bad;
  rand bit malformed;
  rand bit uniform;

  // Weights and knobs set by the test
  int weight_empty = 1;
  int weight_one = 1;
  int weight_odd = 2;
  int weight_near_win = 3;
  int weight_near_two = 3;
  int weight_long = 1;
  int weight_any = 3;
  int min_bauds = 0;
  int max_bauds = 4384;
  bit [OUS_DET_TDEST_W-1:0] dests[$] = '{0};
  int bad_pct = 5;
  int malformed_pct = 0;
  int uniform_pct = 10;
  int gap_pct = 0;
  int gap_max = 8;
  ous_det_channel channel;

  // Filled after randomization
  int z[$];
  ous_det_stream_item items[$];

  constraint c_shape {
    shape dist {
      EMPTY := weight_empty,
      ONE := weight_one,
      ODD := weight_odd,
      NEAR_WIN := weight_near_win,
      NEAR_TWO := weight_near_two,
      LONG := weight_long,
      ANY := weight_any
    };
  }
  constraint c_flags {
    in_bad dist {
      1 := bad_pct,
      0 := 100 - bad_pct
    };
    malformed dist {
      1 := malformed_pct,
      0 := 100 - malformed_pct
    };
    uniform dist {
      1 := uniform_pct,
      0 := 100 - uniform_pct
    };
  }

  function new();
    channel = new();
  endfunction

  // Length, destination and payload, outside the solver
  function void post_randomize();
    case (shape)
      EMPTY: bauds = 0;
      ONE: bauds = 1;
      ODD: bauds = 2 * $urandom_range(400) + 1;
      NEAR_WIN: bauds = $urandom_range(OUS_DET_WIN + 40, OUS_DET_WIN - 40);
      NEAR_TWO: bauds = $urandom_range(2 * OUS_DET_WIN + 40, 2 * OUS_DET_WIN - 40);
      LONG: bauds = $urandom_range(4384, 3968);
      default: bauds = $urandom_range(1000);
    endcase
    if (bauds < min_bauds) bauds = min_bauds;
    if (bauds > max_bauds) bauds = max_bauds;
    dest = dests[$urandom_range(dests.size()-1)];
    build();
  endfunction

  function void build();
    if (uniform) begin
      z.delete();
      for (int k = 0; k < bauds; k++) z.push_back($urandom_range(255) - 128);
    end else channel.samples(bauds, z);
    make_beats();
  endfunction

  // Beats from the samples; a malformed sector gets one bad TKEEP
  function void make_beats();
    int beats;
    int bad_beat;
    items.delete();
    beats = bauds / OUS_DET_LANES + ((bauds % OUS_DET_LANES) != 0 ? 1 : 0);
    if (bauds % OUS_DET_LANES == 0) beats++;
    bad_beat = malformed ? $urandom_range(beats - 1) : -1;
    for (int m = 0; m < beats; m++) begin
      ous_det_stream_item item;
      ous_det_beat b;
      if (gap_pct > 0 && $urandom_range(99) < gap_pct) begin
        item = new();
        item.gap = 1'b1;
        item.cycles = $urandom_range(gap_max, 1);
        items.push_back(item);
      end
      b = new();
      b.data = {$urandom(), $urandom()};
      b.user = $urandom_range(255);
      for (int i = 0; i < OUS_DET_LANES; i++) begin
        int k;
        k = OUS_DET_LANES * m + i;
        if (k < bauds) begin
          b.data[8*i+:8] = 8'(z[k]);
          b.keep[i] = 1'b1;
        end
      end
      b.last = (m == beats - 1);
      b.dest = (m == 0) ? dest : 4'($urandom());
      if (b.last) b.user[OUS_DET_BAD_BIT] = in_bad;
      if (m == bad_beat) begin
        if (!b.last) b.keep = 8'($urandom_range(254));
        else begin
          // A hole: a 1 above some 0
          do b.keep = 8'($urandom_range(255)); while (((b.keep + 1) & b.keep) == 0);
        end
      end
      item = new();
      item.beat = b;
      items.push_back(item);
    end
  endfunction
endclass

// Profile tables: matched to a channel, or any bit pattern
class ous_det_profile_item;
  rand bit matched;
  rand int shift_e;
  rand int shift_llr;
  rand int lambda_max;
  int matched_pct = 80;
  ous_det_channel channel;
  ous_det_profile profile;

  constraint c_kind {
    matched dist {
      1 := matched_pct,
      0 := 100 - matched_pct
    };
  }
  constraint c_shifts {
    shift_e inside {[0 : 3]};
    shift_llr inside {[0 : 4]};
    lambda_max inside {[0 : 40]};
  }

  function new();
    channel = new();
  endfunction

  // Whitened means of every branch from the channel's ideal samples
  function void post_randomize();
    profile = new();
    if (!matched) begin
      foreach (profile.words[w]) profile.words[w] = $urandom();
      profile.words[OUS_DET_PROF_WORD_SHIFT] &= 32'h0000_070F;
      profile.unpack();
      return;
    end
    for (int c = 0; c < OUS_DET_CLASSES; c++) begin
      profile.w0[c] = $urandom_range(3, 1);
      profile.w1[c] = $urandom_range(2) - 1;
      profile.w2[c] = $urandom_range(2) - 1;
      profile.lambda[c] = $urandom_range(lambda_max);
    end
    for (int b = 0; b < OUS_DET_BRANCHES; b++) begin
      int c;
      c = b >> 2;
      profile.mean[b] = profile.w0[c] * channel.ideal(b[4], b[3], b[2]) + profile.w1[c] *
          channel.ideal(b[3], b[2], b[1]) + profile.w2[c] * channel.ideal(b[2], b[1], b[0]);
    end
    profile.shift_e   = shift_e;
    profile.shift_llr = shift_llr;
    profile.pack();
    profile.unpack();
  endfunction
endclass
