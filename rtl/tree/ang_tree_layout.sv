`include "ang_assert.svh"

module ang_tree_layout
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // the layout needs the range size and the metadata base only
  /* verilator lint_off UNUSEDSIGNAL */
  input cfg_t cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */

  output level_bases_t                    bases_o,
  output logic         [  LevelWidth-1:0] top_level_o,
  output logic         [PageRelWidth-1:0] page_mask_o,
  output logic         [PageIdxWidth-1:0] range_page_o
);

  // the metadata base is aligned to the range, so every base is an or of shifts
  level_bases_t bases_d, bases_q;
  logic [LevelWidth-1:0] top_d, top_q;
  logic [PageRelWidth-1:0] page_mask_d, page_mask_q;
  logic [PageIdxWidth-1:0] range_page_q;
  logic [LineIdxWidth-1:0] range_lines, meta_line_base;

  assign range_lines = LineIdxWidth'(1) << (cfg_i.range_log2 - 6'(LineOffsetWidth));
  assign meta_line_base = cfg_i.meta_base[AddrWidth-1:LineOffsetWidth];

  always_comb begin
    logic [LineIdxWidth-1:0] base;
    base = meta_line_base | (range_lines >> 3);
    bases_d[NumLevels] = meta_line_base;
    bases_d[0] = base;
    for (int unsigned level = 1; level < NumLevels; level++) begin
      base = base | (range_lines >> (3 * (level + 1)));
      bases_d[level] = base;
    end
    page_mask_d = PageRelWidth'(cfg_i.range_mask >> PageOffsetWidth);
    unique case (cfg_i.range_log2)
      6'd24: top_d = 3'd3;
      6'd25, 6'd26, 6'd27: top_d = 3'd4;
      6'd28, 6'd29, 6'd30: top_d = 3'd5;
      6'd31, 6'd32, 6'd33: top_d = 3'd6;
      default: top_d = 3'd7;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bases_q <= '0;
      top_q <= 3'd7;
      page_mask_q <= '0;
      range_page_q <= '0;
    end else begin
      bases_q <= bases_d;
      top_q <= top_d;
      page_mask_q <= page_mask_d;
      range_page_q <= cfg_i.range_base[AddrWidth-1:PageOffsetWidth];
    end
  end

  assign bases_o = bases_q;
  assign top_level_o = top_q;
  assign page_mask_o = page_mask_q;
  assign range_page_o = range_page_q;

  `ANG_ASSERT(
      layout_range_legal,
      cfg_i.enable |-> (cfg_i.range_log2 >= 6'(RangeLog2Min)) && (cfg_i.range_log2 <= 6'(RangeLog2Max)))

endmodule
