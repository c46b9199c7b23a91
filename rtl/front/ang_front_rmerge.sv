`include "ang_assert.svh"

// r merge of protected lines, bypass beats and refused bursts, one beat at a time
module ang_front_rmerge
  import ang_pkg::*;
  import ang_front_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          prot_r_valid_i,
  output logic                          prot_r_ready_o,
  input  prot_r_t                       prot_r_i,
  input  logic                          byp_r_valid_i,
  output logic                          byp_r_ready_o,
  input  axi_r_t                        byp_r_i,
  input  logic                          refuse_valid_i,
  output logic                          refuse_ready_o,
  input  refused_rd_t                   refuse_i,
  output logic                          s_r_valid_o,
  input  logic                          s_r_ready_i,
  output axi_r_t                        s_r_o,
  output logic                          s_r_poison_o,
  output logic                          release_valid_o,
  output logic        [SIdMaxWidth-1:0] release_id_o
);

  localparam int unsigned SourceBypass = 0;
  localparam int unsigned SourceRefused = 1;
  localparam int unsigned NumOthers = 2;

  // refused bursts
  logic gen_valid, gen_last, gen_take;
  refused_rd_t gen;
  logic [AxiLenWidth-1:0] gen_beat_q;

  ang_fifo #(
    .Width($bits(refused_rd_t)),
    .Depth(RefuseDepth)
  ) u_refused (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .clear_i(1'b0),
    .push_valid_i(refuse_valid_i),
    .push_ready_o(refuse_ready_o),
    .push_data_i(refuse_i),
    .pop_valid_o(gen_valid),
    .pop_ready_i(gen_take && gen_last),
    .pop_data_o(gen),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign gen_last = (gen_beat_q == gen.len);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gen_beat_q <= '0;
    else if (gen_take) gen_beat_q <= gen_last ? '0 : gen_beat_q + 1'b1;
  end

  // output buffer and spares
  // sources are taken while the second output slot is empty, so neither the
  // tracker nor the memory port sees s_r_ready_i, which only steers entries
  // between the two slots. prot_r_ready_o and byp_r_ready_o come from flops
  // and promise room for one line or beat, which goes to the buffer when it
  // wins arbitration and to its spare otherwise.
  logic out_valid_q, hold_valid_q, spare_valid_d, spare_valid_q, prot_ready_q;
  logic byp_spare_valid_d, byp_spare_valid_q, byp_ready_q;
  r_slot_t out_q, hold_q;
  logic [BeatCountWidth-1:0] out_left_q, hold_left_q;
  prot_r_t spare_q;
  axi_r_t byp_spare_q, byp_beat;

  logic out_final, out_take, out_open, accept, prot_in, byp_in;
  logic prot_request, other_request, prot_turn_q, prot_first, prot_direct;
  logic [NumOthers-1:0] other_requests, other_grant;
  logic load, load_hold, take_prot, take_other;
  logic load_prot, load_spare, load_bypass, load_refused, spare_fill, byp_spare_fill;

  assign out_final = (out_left_q == BeatCountWidth'(1));
  assign out_take = out_valid_q && s_r_ready_i;
  assign out_open = !out_valid_q || (s_r_ready_i && out_final);
  assign accept = !hold_valid_q;
  assign prot_in = prot_r_valid_i && prot_ready_q;
  assign byp_in = byp_r_valid_i && byp_ready_q;

  // protected lines take turns with the other two sources, which take turns
  // among themselves. the turn is decided without prot_r_valid_i, which comes
  // late from the last cipher round, so a line from the port only selects its
  // own slot at the end.
  assign other_requests[SourceBypass] = byp_spare_valid_q || byp_in;
  assign other_requests[SourceRefused] = gen_valid;
  assign other_request = other_requests != '0;
  assign prot_request = spare_valid_q || prot_in;
  assign prot_first = prot_turn_q || !other_request;
  assign prot_direct = accept && prot_ready_q && prot_first;

  assign take_prot = accept && prot_request && prot_first;
  assign take_other = accept && other_request && !take_prot;

  ang_rr_arb #(
    .Num(NumOthers)
  ) u_arb (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .request_i(other_requests),
    .accept_i(take_other),
    .grant_o(other_grant),
    /* verilator lint_off PINCONNECTEMPTY */
    .grant_idx_o(),
    .grant_valid_o()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign load = take_prot || take_other;
  assign load_hold = load && !out_open;
  assign load_prot = prot_direct && prot_r_valid_i;
  assign load_spare = take_prot && spare_valid_q;
  assign load_bypass = take_other && other_grant[SourceBypass];
  assign load_refused = take_other && other_grant[SourceRefused];
  assign spare_fill = prot_in && !load_prot;
  assign byp_spare_fill = byp_in && !load_bypass;
  assign byp_beat = byp_spare_valid_q ? byp_spare_q : byp_r_i;

  assign prot_r_ready_o = prot_ready_q;
  assign byp_r_ready_o = byp_ready_q;
  assign gen_take = load_refused;

  // payload
  // the incoming line passes one mux into either slot, because the tracker
  // may drive it straight from the last cipher round
  r_slot_t prot_slot, source_slot, out_d, hold_d;
  logic [BeatCountWidth-1:0] source_left, out_left_d, hold_left_d;

  assign prot_slot = '{
      r: '{
          id: prot_r_i.id,
          data: prot_r_i.data,
          resp: prot_r_i.resp,
          last: prot_r_i.last && (prot_r_i.beats == BeatCountWidth'(1))
      },
      poison: prot_r_i.poison,
      line_last: prot_r_i.last
  };

  // the slot of any source but a line from the port, chosen from registers
  // and the bypass input alone
  always_comb begin
    source_slot = '{
        r: '{
            id: spare_q.id,
            data: spare_q.data,
            resp: spare_q.resp,
            last: spare_q.last && (spare_q.beats == BeatCountWidth'(1))
        },
        poison: spare_q.poison,
        line_last: spare_q.last
    };
    source_left = spare_q.beats;
    if (!(spare_valid_q && prot_first)) begin
      if (other_grant[SourceBypass]) begin
        source_slot = '{r: byp_beat, poison: 1'b0, line_last: byp_beat.last};
        source_left = BeatCountWidth'(1);
      end else begin
        source_slot = '{
            r: '{id: gen.id, data: '0, resp: gen.resp, last: gen_last},
            poison: 1'b0,
            line_last: gen_last
        };
        source_left = BeatCountWidth'(1);
      end
    end
  end

  // the first slot drains a beat, refills from the second or takes the
  // arbitration winner
  always_comb begin
    out_d = out_q;
    out_left_d = out_left_q;
    if (out_open) begin
      out_d = hold_valid_q ? hold_q : source_slot;
      out_left_d = hold_valid_q ? hold_left_q : source_left;
    end else if (out_take) begin
      out_d.r.last = out_q.line_last && (out_left_q == BeatCountWidth'(2));
      out_left_d = out_left_q - 1'b1;
    end
    if (load_prot && out_open) begin
      out_d = prot_slot;
      out_left_d = prot_r_i.beats;
    end
  end

  always_comb begin
    hold_d = source_slot;
    hold_left_d = source_left;
    if (load_prot) begin
      hold_d = prot_slot;
      hold_left_d = prot_r_i.beats;
    end
  end

  assign spare_valid_d = (spare_valid_q && !load_spare) || spare_fill;
  assign byp_spare_valid_d = (byp_spare_valid_q && !load_bypass) || byp_spare_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_left_q <= '0;
      hold_valid_q <= 1'b0;
      hold_left_q <= '0;
      spare_valid_q <= 1'b0;
      prot_ready_q <= 1'b0;
      byp_spare_valid_q <= 1'b0;
      byp_ready_q <= 1'b0;
      prot_turn_q <= 1'b1;
    end else begin
      if (out_open) out_valid_q <= hold_valid_q || load;
      out_left_q <= out_left_d;
      hold_valid_q <= hold_valid_q ? !out_open : load_hold;
      if (accept) hold_left_q <= hold_left_d;
      spare_valid_q <= spare_valid_d;
      prot_ready_q <= !spare_valid_d;
      byp_spare_valid_q <= byp_spare_valid_d;
      byp_ready_q <= !byp_spare_valid_d;
      if (take_prot) prot_turn_q <= 1'b0;
      else if (take_other) prot_turn_q <= 1'b1;
    end
  end

  // an empty slot or spare loads every cycle, so that no enable waits for
  // the grant; its valid bit says whether the entry counts
  always_ff @(posedge clk_i) begin
    out_q <= out_d;
    if (accept) hold_q <= hold_d;
    if (prot_ready_q) spare_q <= prot_r_i;
    if (byp_ready_q) byp_spare_q <= byp_r_i;
  end

  assign s_r_valid_o = out_valid_q;
  assign s_r_o = out_q.r;
  assign s_r_poison_o = out_q.poison;

  // release to the order table
  assign release_valid_o = out_take && out_q.r.last;
  assign release_id_o = out_q.r.id;

  `ANG_ASSERT_HANDSHAKE(rmerge_s_r, s_r_valid_o, s_r_ready_i, {s_r_o, s_r_poison_o})
  `ANG_ASSERT_HANDSHAKE(rmerge_prot_r, prot_r_valid_i, prot_r_ready_o, prot_r_i)
  `ANG_ASSERT_HANDSHAKE(rmerge_byp_r, byp_r_valid_i, byp_r_ready_o, byp_r_i)
  `ANG_ASSERT(rmerge_prot_beats_nonzero, prot_r_valid_i |-> prot_r_i.beats != '0)
  `ANG_ASSERT(rmerge_spare_empty_when_ready, prot_ready_q |-> !spare_valid_q)
  `ANG_ASSERT(rmerge_byp_spare_empty_when_ready, byp_ready_q |-> !byp_spare_valid_q)
  `ANG_ASSERT(rmerge_left_nonzero, out_valid_q |-> out_left_q != '0)
  `ANG_ASSERT(rmerge_last_on_final_beat, out_valid_q && out_q.r.last |-> out_final)
  `ANG_ASSERT(rmerge_hold_behind_out, hold_valid_q |-> out_valid_q)
  `ANG_ASSERT(rmerge_hold_left_nonzero, hold_valid_q |-> hold_left_q != '0)
  `ANG_ASSERT_ONEHOT0(rmerge_one_source, {load_prot, load_spare, load_bypass, load_refused})
  `ANG_ASSERT(rmerge_prot_loads_when_taken, load_prot |-> take_prot && !spare_valid_q)
  `ANG_ASSERT(rmerge_load_is_a_source,
              load |-> load_prot || load_spare || load_bypass || load_refused)

endmodule
