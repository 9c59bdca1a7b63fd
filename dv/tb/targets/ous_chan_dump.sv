// Channel-only stimulus dump for the model studies

module ous_chan_dump;

  // Beats after the last bit, as the target bench keeps its gate open
  localparam longint TAIL_BEATS = 12;

  `include "ous_channel.svh"
  `include "ous_tgt_sector.svh"

  initial begin
    string list_file;
    string out_dir;
    int list_fd;
    int fd;
    int sectors;
    longint first;
    longint last;
    longint beat;
    logic [47:0] adc;
    ous_tgt_sector s;
    ous_channel ch;

    if (!$value$plusargs("sectors=%s", list_file)) $fatal(1, "missing +sectors=FILE");
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "missing +out=DIR");
    list_fd = $fopen(list_file, "r");
    if (list_fd == 0) $fatal(1, "cannot open %s", list_file);

    ch = new(1);
    beat = 0;
    sectors = 0;
    forever begin
      s = ous_tgt_sector::read(list_fd);
      if (s == null) break;
      s.apply(ch);

      // Four idle beats ahead of the sector give the equalizer its history
      first = beat + 4;
      ch.start_sector(first * 8 + longint'(s.lead));
      fd = $fopen($sformatf("%s/sector_%0d.txt", out_dir, s.id), "w");
      if (fd == 0) $fatal(1, "cannot write into %s", out_dir);
      s.dump_channel(fd, ch, first);
      last = longint'($rtoi(ch.get_instant(ch.num_bits() - 1))) / 8 + TAIL_BEATS;
      while (beat <= last) begin
        adc = ch.next_beat();
        $fdisplay(fd, "adc %0d %012h", beat - first, adc);
        if (s.readers > 1) $fdisplay(fd, "adc1 %0d %012h", beat - first, ch.second_beat());
        beat++;
      end
      $fdisplay(fd, "done");
      $fclose(fd);
      sectors++;
    end
    $display("channel dump: %0d sectors", sectors);
    $finish;
  end

endmodule
