// Elaboration stops on these names when a wrapper keeps its flop array

module ous_macro_fifo_map;
  wire mapped = u_data_ram.g_macro.u_regfile.ren_in;
endmodule

module ous_macro_zone_map;
  wire mapped = u_zone_ram.g_macro.g_bank[0].u_ram.ce_in;
endmodule

bind ous_pck_fifo ous_macro_fifo_map u_macro_map ();
bind ous_ctl ous_macro_zone_map u_macro_map ();
