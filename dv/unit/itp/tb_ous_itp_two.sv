// The unit testbench with two interpolator banks
module tb_ous_itp_two;

  tb_ous_itp #(.READERS(2)) u_tb ();

endmodule
