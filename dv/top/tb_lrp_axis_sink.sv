module tb_lrp_axis_sink
  import lrp_pkg::*;
  import tb_lrp_top_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  longint                       cycle_i,
    input  logic                         active_i,
    input  int                           ready_percent_i,
    input  logic                         tvalid_i,
    output logic                         tready_o,
    input  logic   [StreamDataWidth-1:0] tdata_i,
    input  logic                         tlast_i,
    output int                           trailers_o        // since the last reset
);

  int                     records_fd;
  logic            [63:0] random_q;
  trailer_record_t        trailer;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trailers_o = 0;
      tready_o <= 1'b0;
    end else begin
      if (active_i && tvalid_i && tready_o) begin
        if (tlast_i) $fdisplay(records_fd, "%0d %016h L", cycle_i, tdata_i);
        else $fdisplay(records_fd, "%0d %016h", cycle_i, tdata_i);
        score::check(
            tlast_i == tdata_i[StreamDataWidth-1], $sformatf(
            "tlast %0d with record bit 63 %0d at %0d", tlast_i, tdata_i[StreamDataWidth-1], cycle_i
            ));
        if (tlast_i) begin
          trailer = trailer_record_t'(tdata_i);
          score::check(trailer.frame_number == frame_number_t'(trailers_o), $sformatf(
                       "trailer at %0d carries frame number %0d, expected %0d",
                       cycle_i,
                       trailer.frame_number,
                       trailers_o
                       ));
          trailers_o++;
        end
      end

      random_q = next_random(random_q);
      tready_o <= chance(random_q, ready_percent_i);
    end
  end

  initial begin
    random_q   = 64'(plusarg_int("seed", 1)) ^ 64'h5354_5245_414D_0001;
    trailers_o = 0;
    tready_o   = 1'b0;
    records_fd = open_log("records.txt");
  end

  final $fclose(records_fd);

endmodule
