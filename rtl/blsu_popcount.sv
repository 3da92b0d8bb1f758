// Number of set bits, summed by a balanced adder tree.
module blsu_popcount #(
    parameter  int unsigned Width  = 64,
    localparam int unsigned CountW = $clog2(Width + 1)
) (
    input  logic              clk_i,   // assertions only
    input  logic              rst_ni,  // assertions only
    input  logic [ Width-1:0] bits_i,
    output logic [CountW-1:0] count_o
);

  `include "blsu_assert.svh"

  localparam int unsigned Leaves = 1 << $clog2(Width);

  // Heap order: node n sums nodes 2n and 2n+1, and the leaves sit from Leaves up
  logic [2*Leaves-1:1][CountW-1:0] node;

  for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
    if (leaf < Width) begin : g_bit
      assign node[Leaves+leaf] = CountW'(bits_i[leaf]);
    end else begin : g_pad
      assign node[Leaves+leaf] = '0;
    end
  end

  for (genvar parent = 1; parent < Leaves; parent++) begin : g_sum
    assign node[parent] = node[2*parent] + node[2*parent+1];
  end

  assign count_o = node[1];

  // ASSERTIONS
  `BLSU_ASSERT(CountMatches, count_o == CountW'($countones(bits_i)))
endmodule
