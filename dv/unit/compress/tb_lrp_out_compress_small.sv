// The packer testbench at the reduced sizes of the proof, with words of 4 bins.
module tb_lrp_out_compress_small;
  tb_lrp_out_compress #(
      .Small        (1'b1),
      .SmallWordBins(4)
  ) u_bench ();
endmodule
