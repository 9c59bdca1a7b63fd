// Sector list reader and dump writer shared by the target benches

class ous_tgt_sector;
  int id;
  longint unsigned seed;
  int osr_milli;
  int pw50_centi;
  int freq_ppm;
  int clock_ppm;
  int snr_centidb;
  int jitter_permille;
  int speed_ppm;
  int preamble_bits;
  int data_bits;
  bit [31:0] sync_pattern;
  int peak_centi;
  int asperity_count;
  int dropout_count;
  int lead;
  int delay_micro;
  bit [31:0] zone[32];
  int readers;
  int offset[2];
  int gain_milli[2];
  int asperity_reader;

  // One sector line, two zone lines and the reader line, or null at the end
  // of the file
  static function ous_tgt_sector read(int fd);
    ous_tgt_sector s;
    string line;
    string tag;
    int fields;
    s = new();
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(
          line,
          "%s %d %d %d %d %d %d %d %d %d %d %d %h %d %d %d %d %d",
          tag,
          s.id,
          s.seed,
          s.osr_milli,
          s.pw50_centi,
          s.freq_ppm,
          s.clock_ppm,
          s.snr_centidb,
          s.jitter_permille,
          s.speed_ppm,
          s.preamble_bits,
          s.data_bits,
          s.sync_pattern,
          s.peak_centi,
          s.asperity_count,
          s.dropout_count,
          s.lead,
          s.delay_micro
      );
      if (tag != "sector" || fields != 18) $fatal(1, "bad sector line: %s", line);
      line = "";
      void'($fgets(line, fd));
      fields = $sscanf(
          line,
          "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          tag,
          s.zone[0],
          s.zone[1],
          s.zone[2],
          s.zone[3],
          s.zone[4],
          s.zone[5],
          s.zone[6],
          s.zone[7],
          s.zone[8],
          s.zone[9],
          s.zone[10],
          s.zone[11],
          s.zone[12],
          s.zone[13],
          s.zone[14],
          s.zone[15]
      );
      if (tag != "zone" || fields != 17) $fatal(1, "bad zone line: %s", line);
      line = "";
      void'($fgets(line, fd));
      fields = $sscanf(
          line,
          "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          tag,
          s.zone[16],
          s.zone[17],
          s.zone[18],
          s.zone[19],
          s.zone[20],
          s.zone[21],
          s.zone[22],
          s.zone[23],
          s.zone[24],
          s.zone[25],
          s.zone[26],
          s.zone[27],
          s.zone[28],
          s.zone[29],
          s.zone[30],
          s.zone[31]
      );
      if (tag != "zone" || fields != 17) $fatal(1, "bad zone line: %s", line);
      line = "";
      void'($fgets(line, fd));
      fields = $sscanf(
          line,
          "%s %d %d %d %d %d %d",
          tag,
          s.readers,
          s.offset[0],
          s.offset[1],
          s.gain_milli[0],
          s.gain_milli[1],
          s.asperity_reader
      );
      if (tag != "readers" || fields != 7 || s.readers < 1 || s.readers > 2)
        $fatal(1, "bad reader line: %s", line);
      return s;
    end
    return null;
  endfunction

  function void apply(ous_channel ch);
    ch.reseed(seed);
    ch.settle();
    ch.osr_milli = osr_milli;
    ch.pw50_centi = pw50_centi;
    ch.freq_ppm = freq_ppm;
    ch.clock_ppm = clock_ppm;
    ch.dc_milli = 0;
    ch.snr_db = real'(snr_centidb) / 100.0;
    ch.noise_en = snr_centidb < 9999;
    ch.jitter_rms = real'(jitter_permille) / 1000.0;
    ch.speed_mod = real'(speed_ppm) * 1.0e-6;
    ch.preamble_bits = preamble_bits;
    ch.data_bits = data_bits;
    ch.sync_pattern = sync_pattern;
    ch.peak_lsb = real'(peak_centi) / 100.0;
    ch.asperity_count = asperity_count;
    ch.dropout_count = dropout_count;
    ch.readers = readers;
    for (int r = 0; r < 2; r++) begin
      ch.reader_offset[r] = real'(offset[r]) / 64.0;
      ch.reader_gain[r] = real'(gain_milli[r]) / 1000.0;
    end
    ch.asperity_reader = asperity_reader;
    ch.prepare();
  endfunction

  // Sector header, bits and true instants
  function void dump_channel(int fd, ous_channel ch, longint start_beat);
    int unsigned k;
    $fdisplay(fd, "sector %0d", id);
    $fdisplay(fd, "param seed %0d", seed);
    $fdisplay(fd, "param osr_milli %0d", osr_milli);
    $fdisplay(fd, "param pw50_centi %0d", pw50_centi);
    $fdisplay(fd, "param freq_ppm %0d", freq_ppm);
    $fdisplay(fd, "param clock_ppm %0d", clock_ppm);
    $fdisplay(fd, "param snr_centidb %0d", snr_centidb);
    $fdisplay(fd, "param preamble_bits %0d", preamble_bits);
    $fdisplay(fd, "param data_bits %0d", data_bits);
    $fdisplay(fd, "param sync_last %0d", ch.sync_last_bit());
    $fdisplay(fd, "param start_beat %0d", start_beat);
    $fdisplay(fd, "param spb %.12f", ch.samples_per_bit());
    $fdisplay(fd, "param noise_rms %.6f", ch.noise_rms());
    $fdisplay(fd, "param idle_level %0d", ch.idle_level());
    $fdisplay(fd, "param readers %0d", readers);
    $fdisplay(fd, "param offset0 %0d", offset[0]);
    $fdisplay(fd, "param offset1 %0d", offset[1]);
    $fdisplay(fd, "param gain0_milli %0d", gain_milli[0]);
    $fdisplay(fd, "param gain1_milli %0d", gain_milli[1]);
    for (int w = 0; w < 32; w++) $fdisplay(fd, "zone %0d %08h", w, zone[w]);
    for (k = 0; k < ch.num_bits(); k++)
    $fdisplay(fd, "bit %0d %0d %.10f", k, ch.get_bit(k), ch.get_instant(k));
  endfunction
endclass
