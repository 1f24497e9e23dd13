// Adder tree with its sum registered

`include "mrj_assert.svh"

module mrj_trk_corr_tree #(
    parameter int unsigned Inputs = 21,
    parameter int unsigned Width  = 10
) (
    input  logic                                clk_i,
    input  logic        [Inputs-1:0][Width-1:0] operands_i,
    output logic signed [ Width-1:0]            sum_o
);

  localparam int unsigned Levels = (Inputs > 1) ? $clog2(Inputs) : 1;

  // Node i of a level sums operands i x 2^level to (i + 1) x 2^level - 1
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Count = (Inputs + (1 << level) - 1) >> level;
    localparam int unsigned Next = (Count + 1) / 2;

    logic signed [Width-1:0] node[Next];

    for (genvar index = 0; index < Next; index++) begin : g_node
      logic signed [Width-1:0] left, right, value;

      if (level == 0) begin : g_operands
        assign left = operands_i[2*index];
        if (2 * index + 1 < Inputs) begin : g_pair
          assign right = operands_i[2*index+1];
        end else begin : g_single
          assign right = '0;
        end
      end else begin : g_nodes
        assign left = g_level[level-1].node[2*index];
        if (2 * index + 1 < Count) begin : g_pair
          assign right = g_level[level-1].node[2*index+1];
        end else begin : g_single
          assign right = '0;
        end
      end

      assign value = left + right;

      if (level + 1 == Levels) begin : g_register
        always_ff @(posedge clk_i) begin
          node[index] <= value;
        end
      end else begin : g_wire
        assign node[index] = value;
      end
    end
  end

  assign sum_o = g_level[Levels-1].node[0];

  `MRJ_STATIC_ASSERT(TwoInputsOrMore, Inputs >= 2)

endmodule
