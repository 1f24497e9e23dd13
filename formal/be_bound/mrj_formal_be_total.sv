// Reader release bound from the reader's proved counting properties alone

`include "mrj_formal.svh"

module mrj_formal_be_total
  import mrj_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      clear_i,
    input logic      [SegCountW-1:0] seg_count_i,
    input fft_size_e                 fft_size_i,
    input logic                      start_i,
    input logic                      fetch_busy_i,
    input logic                      rd_en_i,
    input logic                      fft_valid_i,
    input logic                      fft_ready_i,
    input fft_in_t                   fft_i,
    input logic                      release_i,
    input logic                      idle_i
);

  `MRJ_RESET_FIRST

  mrj_be_reader_check u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .seg_count_i (seg_count_i),
      .fft_size_i  (fft_size_i),
      .start_i     (start_i),
      .fetch_busy_o(fetch_busy_i),
      .rd_en_o     (rd_en_i),
      .fft_valid_o (fft_valid_i),
      .fft_ready_i (fft_ready_i),
      .fft_o       (fft_i),
      .release_o   (release_i),
      .idle_o      (idle_i)
  );

  logic unused_first;

  assign unused_first = formal_first_q;

endmodule
