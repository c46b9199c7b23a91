`include "ang_assert.svh"

module ang_policy_page_cache
  import ang_pkg::*;
  import ang_policy_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic                                     read_valid_i,
  input  logic        [SetWidth+ChunkIdxWidth-1:0] read_index_i,
  input  logic                                     lookup_valid_i,
  input  logic        [            GroupWidth-1:0] lookup_group_i,
  input  logic        [        ChunkByteWidth-1:0] lookup_byte_i,
  output logic                                     result_hit_o,
  output page_entry_t                              result_entry_o,

  input  logic [    NumWalks-1:0]                 install_request_i,
  input  logic [    NumWalks-1:0][GroupWidth-1:0] install_group_i,
  input  logic [    NumWalks-1:0][ DataWidth-1:0] install_line_i,
  output logic                                    install_done_o,
  output logic                                    install_written_o,
  output logic [WalkIdxWidth-1:0]                 install_slot_o,

  input logic                  inval_valid_i,
  input logic                  inval_all_i,
  input logic [GroupWidth-1:0] inval_group_i
);

  typedef enum logic [1:0] {
    InstallIdle = 2'd0,
    InstallPrepare = 2'd1,
    InstallWrite = 2'd2,
    InstallPublish = 2'd3
  } install_state_e;

  logic [PageSets-1:0][PageWays-1:0] valid_d, valid_q;
  logic [PageTagWidth-1:0] tag_q[PageSets][PageWays];
  logic [PageSets-1:0][WayWidth-1:0] victim_q;

  // tags are compared in the cycle after the line read, against the state
  // of that cycle
  logic [SetWidth-1:0] lookup_set;
  logic [PageTagWidth-1:0] lookup_tag;
  logic [PageWays-1:0] lookup_hit;
  logic [PageWays*ChunkWidth-1:0] read_data;

  assign lookup_set = lookup_group_i[SetWidth-1:0];
  assign lookup_tag = lookup_group_i[GroupWidth-1:SetWidth];

  always_comb begin
    logic [7:0] entry_bits;
    entry_bits = '0;
    for (int unsigned way = 0; way < PageWays; way++) begin
      lookup_hit[way] = lookup_valid_i && valid_q[lookup_set][way]
          && (tag_q[lookup_set][way] == lookup_tag);
      if (lookup_hit[way]) entry_bits |= read_data[way*ChunkWidth+8*lookup_byte_i+:8];
    end
    result_entry_o = page_entry_t'(entry_bits);
  end

  assign result_hit_o = (lookup_hit != '0);

  // install sequence
  install_state_e state_d, state_q;
  logic [WalkIdxWidth-1:0] slot_d, slot_q;
  logic [GroupWidth-1:0] group_d, group_q;
  logic [SetWidth-1:0] install_set, inval_set;
  logic [PageTagWidth-1:0] install_tag, inval_tag;
  logic [WayWidth-1:0] way_d, way_q;
  logic [ChunkIdxWidth-1:0] chunk_d, chunk_q;
  logic [WalkIdxWidth-1:0] request_slot;
  logic [PageWays-1:0] present, empty;
  logic [WayWidth-1:0] victim;
  logic abort, claim_way, write_en, set_valid;
  logic [ChunkWidth-1:0] chunk_data;

  assign install_set = group_q[SetWidth-1:0];
  assign install_tag = group_q[GroupWidth-1:SetWidth];
  assign inval_set   = inval_group_i[SetWidth-1:0];
  assign inval_tag   = inval_group_i[GroupWidth-1:SetWidth];

  always_comb begin
    request_slot = '0;
    for (int w = NumWalks - 1; w >= 0; w--) begin
      if (install_request_i[w]) request_slot = WalkIdxWidth'(w);
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < PageWays; way++) begin
      present[way] = valid_q[install_set][way] && (tag_q[install_set][way] == install_tag);
      empty[way]   = !valid_q[install_set][way];
    end
    victim = victim_q[install_set];
    for (int way = PageWays - 1; way >= 0; way--) begin
      if (empty[way]) victim = WayWidth'(way);
    end
  end

  // a stale walk must not leave its line behind
  assign abort = !install_request_i[slot_q]
      || (inval_valid_i && (inval_all_i || (inval_group_i == group_q)));

  always_comb begin
    state_d = state_q;
    slot_d = slot_q;
    group_d = group_q;
    way_d = way_q;
    chunk_d = chunk_q;
    install_done_o = 1'b0;
    claim_way = 1'b0;
    write_en = 1'b0;
    set_valid = 1'b0;

    unique case (state_q)
      InstallIdle: begin
        if (install_request_i != '0) begin
          slot_d  = request_slot;
          group_d = install_group_i[request_slot];
          state_d = InstallPrepare;
        end
      end

      InstallPrepare: begin
        if (abort || (present != '0)) begin
          install_done_o = 1'b1;
          state_d = InstallIdle;
        end else begin
          claim_way = 1'b1;
          way_d = victim;
          chunk_d = '0;
          state_d = InstallWrite;
        end
      end

      InstallWrite: begin
        if (abort) begin
          install_done_o = 1'b1;
          state_d = InstallIdle;
        end else begin
          write_en = 1'b1;
          chunk_d  = chunk_q + 1'b1;
          if (chunk_q == ChunkIdxWidth'(ChunksPerLine - 1)) state_d = InstallPublish;
        end
      end

      // a lookup that read the line in the last write cycle saw the old chunk,
      // so the way turns valid one cycle after it
      InstallPublish: begin
        set_valid = !abort;
        install_done_o = 1'b1;
        state_d = InstallIdle;
      end
    endcase
  end

  assign install_written_o = set_valid;
  assign install_slot_o = slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= InstallIdle;
      slot_q  <= '0;
      group_q <= '0;
      way_q   <= '0;
      chunk_q <= '0;
    end else begin
      state_q <= state_d;
      slot_q  <= slot_d;
      group_q <= group_d;
      way_q   <= way_d;
      chunk_q <= chunk_d;
    end
  end

  // tags and valid bits, invalidation last so that it wins
  always_comb begin
    valid_d = valid_q;
    if (claim_way) valid_d[install_set][victim] = 1'b0;
    if (set_valid) valid_d[install_set][way_q] = 1'b1;
    if (inval_valid_i) begin
      if (inval_all_i) begin
        valid_d = '0;
      end else begin
        for (int unsigned way = 0; way < PageWays; way++) begin
          if (tag_q[inval_set][way] == inval_tag) begin
            valid_d[inval_set][way] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else begin
      valid_q <= valid_d;
      if (claim_way) victim_q[install_set] <= victim + 1'b1;
    end
  end

  // tags are read only under their valid bit
  always_ff @(posedge clk_i) begin
    if (claim_way) tag_q[install_set][victim] <= install_tag;
  end

  // one chunk of eight page entries per write, one array per way
  assign chunk_data = install_line_i[slot_q][ChunkWidth*chunk_q+:ChunkWidth];

  for (genvar way = 0; way < PageWays; way++) begin : gen_way
    ang_ram_1r1w #(
      .Depth(PageRamDepth),
      .Width(ChunkWidth)
    ) u_lines (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .read_en_i(read_valid_i),
      .read_addr_i(read_index_i),
      .read_data_o(read_data[way*ChunkWidth+:ChunkWidth]),
      .write_en_i(write_en && (way_q == WayWidth'(way))),
      .write_addr_i({install_set, chunk_q}),
      .write_data_i(chunk_data),
      .write_mask_i('1)
    );
  end

  `ANG_ASSERT(page_hit_unique, $onehot0(lookup_hit))
  `ANG_ASSERT(page_lookup_after_read, lookup_valid_i |-> $past(read_valid_i))
  `ANG_ASSERT(page_install_single_copy, set_valid |-> !(present != '0))
  `ANG_ASSERT(page_install_way_free,
              (state_q inside {InstallWrite, InstallPublish}) |-> !valid_q[install_set][way_q])
  `ANG_ASSERT_KNOWN(page_lookup_known, {read_valid_i, lookup_valid_i})
  `ANG_ASSERT_KNOWN(page_install_known, {install_done_o, write_en})
  `ANG_ASSERT_INIT(page_sets_power_of_two, PageSets == (1 << SetWidth))

endmodule
