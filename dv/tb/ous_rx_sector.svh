// One sector as received on the stream

class ous_rx_sector;
  bit [7:0] sample[$];
  bit bits[$];
  int beats;
  bit bad;
  bit [3:0] dest;
  bit dest_mixed;
  longint first_cycle;
  longint last_cycle;

  function new();
    beats = 0;
    bad = 1'b0;
    dest = '0;
    dest_mixed = 1'b0;
    first_cycle = -1;
    last_cycle = -1;
  endfunction

  function void add(bit [63:0] tdata, bit [8:0] tuser, bit [7:0] tkeep, bit [3:0] tdest,
                    longint cycle);
    if (first_cycle < 0) dest = tdest;
    else if (tdest != dest) dest_mixed = 1'b1;
    if (first_cycle < 0) first_cycle = cycle;
    last_cycle = cycle;
    beats++;
    for (int i = 0; i < OUS_LANES; i++)
    if (tkeep[i]) begin
      sample.push_back(tdata[8*i+:8]);
      bits.push_back(tuser[i]);
    end
  endfunction

  function int count();
    return sample.size();
  endfunction
endclass
