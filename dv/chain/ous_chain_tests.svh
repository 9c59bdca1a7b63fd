// Chained runs: channel sectors through the front end and the detector

class ous_chain_tests extends ous_tests;
  localparam int ZONE = 1;

  ous_chain_env chain;

  // Run knobs, from plusargs
  int sectors;
  int pw50_centi;
  real snr_db;
  real ber_limit;
  string profile_path;
  string dump_path;

  // Bit counts over the data bits of every sector
  longint data_bits;
  longint det_errors;
  longint fe_errors;
  int aligned_sectors;

  function new(ous_chain_env chain);
    super.new(chain.fe);
    this.chain = chain;
    sectors = 4;
    pw50_centi = 200;
    snr_db = 22.0;
    ber_limit = 1.0e-2;
    profile_path = "";
    dump_path = "";
    data_bits = 0;
    det_errors = 0;
    fe_errors = 0;
    aligned_sectors = 0;
  endfunction

  task run_chain(string test_name, output bit known);
    name  = test_name;
    known = 1'b1;
    void'($value$plusargs("SECTORS=%d", sectors));
    void'($value$plusargs("PW50=%d", pw50_centi));
    void'($value$plusargs("SNR=%f", snr_db));
    void'($value$plusargs("BER_LIMIT=%f", ber_limit));
    void'($value$plusargs("PROFILE=%s", profile_path));
    void'($value$plusargs("TRAIN_DUMP=%s", dump_path));
    case (test_name)
      "chain": t_chain();
      "chain_train": t_chain_train();
      "det_reset_alone": t_det_reset_alone();
      default: known = 1'b0;
    endcase
  endtask

  // Zone of the front end for the channel, and its sync mark window
  task setup_front_end();
    env.channel.osr_milli = 2000;
    env.channel.pw50_centi = pw50_centi;
    env.channel.snr_db = snr_db;
    env.channel.preamble_bits = 256;
    env.channel.data_bits = 4096;
    readback_zone(ZONE, step_of(2000), 24);
    env.select_zone(ZONE);
    env.regs.set_sync(env.channel.sync_pattern, 1'b1, 6, 200, 200);
  endtask

  // Profile words from a case file: '#' lines, then one hex word a line
  function bit read_profile(string path, output bit [31:0] words[OUS_DET_PROF_WORDS]);
    int fd;
    int count;
    string line;
    bit [31:0] word;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      ous_report::error(name, {"cannot open the profile file ", path});
      return 1'b0;
    end
    count = 0;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%h", word) != 1 || count >= OUS_DET_PROF_WORDS) begin
        ous_report::error(name, {"profile file line not read: ", line});
        count = -1;
        break;
      end
      words[count] = word;
      count++;
    end
    $fclose(fd);
    if (count != OUS_DET_PROF_WORDS) begin
      ous_report::error(name, $sformatf(
                        "profile file holds %0d words, expected %0d", count, OUS_DET_PROF_WORDS));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // One channel sector through both blocks. The output baud of channel bit
  // j is offset + j, from the front end's sync mark stamp.
  task sector(int index, output ous_rx_sector fe_rx, output ous_rx_sector det_rx, output int offset,
              output bit aligned);
    bit [31:0] info;
    bit [31:0] sync_index;
    env.sector_seed = 64'(seed_base()) * 64'd100000 + 64'(index) + 64'd1;
    env.channel_sector();
    chain.drain();
    env.regs.read(OUS_REG_SECTOR_INFO, info);
    env.regs.read(OUS_REG_SYNC_INDEX, sync_index);
    report_only();
    fe_rx   = null;
    det_rx  = null;
    aligned = 1'b0;
    offset  = 0;
    expect_equal(env.sb.rx.size(), index + 1, "front end sectors");
    expect_equal(chain.det_rx.size(), index + 1, "detector sectors");
    if (env.sb.rx.size() != index + 1 || chain.det_rx.size() != index + 1) return;
    fe_rx  = env.sb.rx[index];
    det_rx = chain.det_rx[index];
    expect_equal(det_rx.count(), fe_rx.count(), $sformatf(
                 "sector %0d bauds out of the detector", index));
    expect_true(fe_rx.dest == ZONE && !fe_rx.dest_mixed, $sformatf(
                "sector %0d: TDEST %0d, expected zone %0d on every beat", index, fe_rx.dest, ZONE));
    expect_true(info[OUS_SI_SYNC_FOUND], $sformatf("sector %0d: no sync mark found", index));
    if (!info[OUS_SI_SYNC_FOUND]) return;
    offset = int'(sync_index[15:0]) - int'(env.channel.sync_last_bit());
    if (env.bit0_baud >= 0)
      expect_equal(offset, env.bit0_baud, $sformatf(
                   "sector %0d: bit 0 by the sync mark stamp against its placement", index));
    aligned = 1'b1;
    aligned_sectors++;
    $display(
        "NOTE  [%s] sector %0d: %0d bauds, mark ends on baud %0d, bit 0 on baud %0d (placed on %0d)",
        name, index, fe_rx.count(), sync_index[15:0], offset, env.bit0_baud);
  endtask

  function int seed_base();
    int unsigned s;
    s = 1;
    void'($value$plusargs("SEED=%d", s));
    return int'(s);
  endfunction

  // Errors of the hard decisions over the data bits of one sector
  function void count_errors(int index, ous_rx_sector fe_rx, ous_rx_sector det_rx, int offset);
    int first;
    int last;
    int det_count;
    int fe_count;
    first = int'(env.channel.data_first_bit());
    last = int'(env.channel.num_bits());
    det_count = 0;
    fe_count = 0;
    for (int j = first; j < last; j++) begin
      int k;
      bit written;
      k = offset + j;
      written = env.channel.get_bit(j);
      if (k < 0 || k >= det_rx.count()) begin
        det_count++;
        fe_count++;
        continue;
      end
      if (det_rx.bits[k] != written) det_count++;
      if (fe_rx.bits[k] != written) fe_count++;
    end
    data_bits += last - first;
    det_errors += det_count;
    fe_errors += fe_count;
    $display("NOTE  [%s] sector %0d: %0d data bits, %0d detector errors, %0d slicer errors", name,
             index, last - first, det_count, fe_count);
  endfunction

  task t_chain();
    bit [31:0] words[OUS_DET_PROF_WORDS];
    bit [31:0] valid;
    real ber;
    if (profile_path == "") begin
      ous_report::error(name, "no +PROFILE= file given");
      return;
    end
    if (!read_profile(profile_path, words)) return;
    setup_front_end();
    chain.load_profile(ZONE, words);
    chain.det_apb.read(OUS_DET_REG_PROF_VALID, valid);
    expect_true(valid[ZONE], "detector profile not valid after its commit");
    chain.det_sink.set_random(85);

    for (int s = 0; s < sectors; s++) begin
      ous_rx_sector fe_rx;
      ous_rx_sector det_rx;
      int offset;
      bit aligned;
      sector(s, fe_rx, det_rx, offset, aligned);
      if (aligned) count_errors(s, fe_rx, det_rx, offset);
    end

    expect_equal(aligned_sectors, sectors, "sectors aligned on their sync mark");
    expect_equal(chain.det_sb.sectors_out, sectors, "sectors compared with the detector model");
    expect_true(data_bits > 0, "no data bit counted");
    if (data_bits == 0) return;
    ber = real'(det_errors) / real'(data_bits);
    $display(
        "MEASURE chain BER: %0d errors in %0d data bits (%0d sectors), BER %0.3e at PW50/T %0.2f, input SNR %0.1f dB; the front end's slicer %0d errors",
        det_errors, data_bits, aligned_sectors, ber, real'(pw50_centi) / 100.0, snr_db, fe_errors);
    expect_true(ber <= ber_limit, $sformatf("BER %0.3e above the ceiling %0.1e", ber, ber_limit));
  endtask

  // Reset kinds of det_reset_alone
  localparam int RESET_PULSE = 0;
  localparam int RESET_SHORT = 1;
  localparam int RESET_LONG = 2;

  // One reset of the detector alone in mid-sector, with a beat on the port
  // and the detector taking it. A long one holds the front end's stream for
  // 200 to 400 cycles, several times the 64-beat FIFO at the sector's rate.
  // At OSR 2 the front end makes a beat every other cycle, so a beat at the
  // edge after the fall needs a backlog. The detector's output is stalled
  // until the front end's FIFO holds 2 beats, and the fall comes while the
  // detector takes them back to back. The detector takes about 100 cycles
  // to start again, so the FIFO is near 50 beats by then.
  task reset_in_sector(int index, int kind, bit backlog);
    int beats;
    int edges;
    realtime fall;
    realtime rise;
    bit found;
    case (kind)
      RESET_PULSE: edges = 1;
      RESET_SHORT: edges = $urandom_range(6, 2);
      default: edges = $urandom_range(400, 200);
    endcase
    beats = (kind == RESET_LONG || backlog) ? $urandom_range(200, 20) : $urandom_range(500, 20);
    chain.wait_traffic(beats, 1, 20000, found);
    if (found && backlog) begin
      chain.det_sink.stall(100000);
      for (int n = 0; n < 1000 && env.sb.pck.level() < 2; n++) env.cycles(1);
      chain.det_sink.stall(0);
      expect_true(env.sb.pck.level() >= 2, $sformatf(
                  "sector %0d: front end FIFO at %0d beats after the output stall",
                  index,
                  env.sb.pck.level()
                  ));
      chain.wait_traffic(beats, 2, 200, found);
    end
    expect_true(found, $sformatf(
                "sector %0d: no cycle after beat %0d with a beat on the port and the detector ready%s",
                index,
                beats,
                backlog ? " and a backlog" : ""
                ));
    if (!found) return;
    fall = 0.1 * $urandom_range(29, 1);
    rise = 0.1 * $urandom_range(29, 1);
    $display("NOTE  [%s] sector %0d: detector reset at beat %0d, front end FIFO level %0d", name,
             index, env.sb.beat_in_sector, env.sb.pck.level());
    chain.det_reset(fall, edges, rise);
  endtask

  // The detector reset alone, in every odd sector, while the front end runs
  // on. Each run has a one-cycle pulse on a backlog, a pulse of 2 to 6
  // cycles and a reset that overflows the front end's FIFO, and the rest of
  // its resets are pulses of either kind, half of them on a backlog.
  task t_det_reset_alone();
    bit [31:0] words[OUS_DET_PROF_WORDS];
    bit [31:0] valid;
    int kinds[$];
    bit backlogs[$];
    int planned;
    real ber;
    if (profile_path == "") begin
      ous_report::error(name, "no +PROFILE= file given");
      return;
    end
    if (!read_profile(profile_path, words)) return;
    planned = sectors / 2;
    if (planned < 3) begin
      ous_report::error(name, $sformatf("%0d sectors give %0d resets, 3 needed", sectors, planned));
      return;
    end
    kinds = {RESET_PULSE, RESET_SHORT, RESET_LONG};
    backlogs = {1'b1, 1'b0, 1'b0};
    while (kinds.size() < planned) begin
      kinds.push_back($urandom_range(RESET_SHORT, RESET_PULSE));
      backlogs.push_back($urandom_range(1, 0));
    end
    for (int i = kinds.size() - 1; i > 0; i--) begin
      int j;
      int kind;
      bit backlog;
      j = $urandom_range(i, 0);
      kind = kinds[i];
      kinds[i] = kinds[j];
      kinds[j] = kind;
      backlog = backlogs[i];
      backlogs[i] = backlogs[j];
      backlogs[j] = backlog;
    end

    setup_front_end();
    chain.load_profile(ZONE, words);
    chain.det_apb.read(OUS_DET_REG_PROF_VALID, valid);
    expect_true(valid[ZONE], "detector profile not valid after its commit");
    chain.det_sink.set_random(85);

    for (int s = 0; s < sectors; s++) begin
      bit [31:0] info;
      bit [31:0] status;
      bit [31:0] sync_index;
      bit with_reset;
      int kind;
      ous_rx_sector fe_rx;
      ous_rx_sector det_rx;
      with_reset = (s % 2 == 1);
      kind = with_reset ? kinds[s/2] : -1;
      env.sector_seed = 64'(seed_base()) * 64'd100000 + 64'(s) + 64'd1;
      fork
        env.channel_sector();
        if (with_reset) reset_in_sector(s, kind, backlogs[s/2]);
      join
      chain.drain();
      env.regs.read(OUS_REG_SYNC_INDEX, sync_index);
      sector_report(info, status);

      // Front end: backpressure only, and an overflow after the long reset
      expect_equal(env.sb.rx.size(), s + 1, "front end sectors");
      expect_equal(chain.det_rx.size(), s + 1, "detector sectors, cut ones joined to the next");
      if (env.sb.rx.size() != s + 1 || chain.det_rx.size() != s + 1) return;
      fe_rx  = env.sb.rx[s];
      det_rx = chain.det_rx[s];
      expect_true(info[OUS_SI_SYNC_FOUND], $sformatf("sector %0d: no sync mark found", s));
      if (kind == RESET_LONG) begin
        expect_true(status[OUS_ST_OVERFLOW], $sformatf(
                    "sector %0d: OVERFLOW not set after a long detector reset", s));
        expect_true(info[OUS_SI_OVERFLOW] && info[OUS_SI_BAD] && fe_rx.bad, $sformatf(
                    "sector %0d: not closed bad with a drop after a long detector reset", s));
      end else if (!(with_reset && backlogs[s/2])) begin
        expect_true(!status[OUS_ST_OVERFLOW] && !info[OUS_SI_OVERFLOW], $sformatf(
                    "sector %0d: overflow without a long stall", s));
      end
      if (!info[OUS_SI_OVERFLOW])
        expect_equal(fe_rx.count(), info[OUS_SI_BAUDS_LSB+:16], $sformatf(
                     "sector %0d: bauds on the stream against SECTOR_INFO", s));

      // Detector: a cut sector closes bad, a whole one as the front end's
      if (with_reset) begin
        expect_true(det_rx.bad, $sformatf("sector %0d: cut by a reset, closes good", s));
        chain.load_profile(ZONE, words);
        chain.det_apb.read(OUS_DET_REG_PROF_VALID, valid);
        expect_true(valid[ZONE], $sformatf("sector %0d: profile not valid after its reload", s));
      end else begin
        int offset;
        expect_equal(det_rx.count(), fe_rx.count(), $sformatf(
                     "sector %0d bauds out of the detector", s));
        if (s > 0)
          expect_equal(det_rx.bad, fe_rx.bad, $sformatf(
                       "sector %0d: bad flag out of the detector against the front end's", s));
        offset = int'(sync_index[15:0]) - int'(env.channel.sync_last_bit());
        if (info[OUS_SI_SYNC_FOUND]) begin
          aligned_sectors++;
          count_errors(s, fe_rx, det_rx, offset);
        end
      end
    end

    // Every reset seen and checked
    expect_equal(chain.det_resets, planned, "detector resets made");
    expect_equal(chain.det_sb.resets, chain.det_resets, "detector resets seen by its scoreboard");
    expect_equal(chain.first_checked, chain.det_resets + 1, "first sectors after a reset checked");
    $display("STATS %s: %0d detector resets, %0d beats taken at the edge entering reset, front end FIFO at most %0d beats",
             name, chain.det_resets, chain.entering_beats, env.sb.pck.max_level);
    expect_true(data_bits > 0, "no data bit counted");
    if (data_bits == 0) return;
    ber = real'(det_errors) / real'(data_bits);
    $display("MEASURE %s BER: %0d errors in %0d data bits (%0d whole sectors); the front end's slicer %0d errors",
             name, det_errors, data_bits, aligned_sectors, fe_errors);
    expect_true(ber <= ber_limit, $sformatf("BER %0.3e above the ceiling %0.1e", ber, ber_limit));
  endtask

  // Known-data sectors for training: the stream samples of every data bit
  // with the bit, one sector a line pair, for the profile generator
  task t_chain_train();
    int fd;
    if (dump_path == "") begin
      ous_report::error(name, "no +TRAIN_DUMP= file given");
      return;
    end
    fd = $fopen(dump_path, "w");
    if (fd == 0) begin
      ous_report::error(name, {"cannot write ", dump_path});
      return;
    end
    setup_front_end();
    $fdisplay(fd, "# pw50_centi %0d snr_db %0.2f osr_milli %0d", pw50_centi, snr_db,
              env.channel.osr_milli);
    for (int s = 0; s < sectors; s++) begin
      ous_rx_sector fe_rx;
      ous_rx_sector det_rx;
      int offset;
      bit aligned;
      int first;
      int last;
      string bits_line;
      string z_line;
      sector(s, fe_rx, det_rx, offset, aligned);
      if (!aligned) continue;
      first = int'(env.channel.data_first_bit());
      last  = int'(env.channel.num_bits());
      expect_true(offset + first >= 0 && offset + last <= fe_rx.count(), $sformatf(
                  "sector %0d: data bits outside the stream", s));
      if (offset + first < 0 || offset + last > fe_rx.count()) continue;
      bits_line = "";
      z_line = "";
      for (int j = first; j < last; j++) begin
        bits_line = {bits_line, env.channel.get_bit(j) ? "1" : "0"};
        z_line = {z_line, $sformatf(" %0d", $signed(fe_rx.sample[offset+j]))};
      end
      $fdisplay(fd, "bits %s", bits_line);
      $fdisplay(fd, "z%s", z_line);
    end
    $fclose(fd);
    expect_equal(aligned_sectors, sectors, "sectors aligned on their sync mark");
  endtask
endclass
