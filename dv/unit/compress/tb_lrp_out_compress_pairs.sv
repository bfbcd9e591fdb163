// The packer testbench at the reduced sizes of the proof, with words of 2 bins.
module tb_lrp_out_compress_pairs;
  tb_lrp_out_compress #(
      .Small        (1'b1),
      .SmallWordBins(2)
  ) u_bench ();
endmodule
