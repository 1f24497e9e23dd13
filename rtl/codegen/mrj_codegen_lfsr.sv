// One 14-stage Fibonacci register of the LFSR code source

`include "mrj_assert.svh"

module mrj_codegen_lfsr
  import mrj_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  lfsr_cfg_t             cfg_i,
    input  logic                  start_i,
    input  logic                  advance_i,
    input  logic                  wrap_i,
    input  logic                  restore_i,
    input  logic      [ChipW-1:0] restore_state_i,
    input  logic      [ChipW-1:0] restore_count_i,
    output logic      [ChipW-1:0] state_o,
    output logic      [ChipW-1:0] count_o,
    output logic                  chip_o
);

  logic [ChipW-1:0] state_d, state_q;
  logic [ChipW-1:0] count_d, count_q;
  logic [ChipW-1:0] count_next;
  logic             short_reload;

  assign count_next   = count_q + 1'b1;
  assign short_reload = (cfg_i.short_len != '0) && (count_next == cfg_i.short_len);

  always_comb begin
    state_d = state_q;
    count_d = count_q;
    if (start_i) begin
      state_d = cfg_i.init;
      count_d = '0;
    end else if (restore_i) begin
      state_d = restore_state_i;
      count_d = restore_count_i;
    end else if (advance_i) begin
      if (wrap_i || short_reload) begin
        state_d = cfg_i.init;
        count_d = '0;
      end else begin
        state_d = {state_q[ChipW-2:0], ^(state_q & cfg_i.taps)};
        count_d = count_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
    end
  end

  assign state_o = state_q;
  assign count_o = count_q;
  assign chip_o  = ^(state_q & cfg_i.out_mask);

  `MRJ_ASSERT(OneOperation, $onehot0({start_i, restore_i, advance_i}))

endmodule
