`include "ang_assert.svh"

// aes-128 operations enter four stages after aes-256 ones, so every operation
// leaves from the last stage and two operations can only meet in a stage if
// they would leave in the same cycle
module ang_aes_pipeline
  import ang_pkg::*;
#(
  parameter int unsigned NumBlocks = BlocksPerLine,
  parameter int unsigned TagWidth = LaneTagWidth,
  parameter bit EnableInverse = 1'b1,
  parameter bit EnableTweak = 1'b1,
  parameter bit EnableAes256 = 1'b1,
  localparam int unsigned KeyBits = 2 * BlockWidth
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  start_valid_i,
  input  logic                                  start_inverse_i,
  input  logic                                  start_aes256_i,
  input  logic [   KeyBits-1:0]                 start_key_i,
  input  logic [ NumBlocks-1:0][BlockWidth-1:0] start_blocks_i,
  input  logic [BlockWidth-1:0]                 start_tweak_i,
  input  logic [  TagWidth-1:0]                 start_tag_i,
  output logic                                  done_valid_o,
  output logic [ NumBlocks-1:0][BlockWidth-1:0] done_blocks_o,
  output logic [  TagWidth-1:0]                 done_tag_o
);

  localparam int unsigned NumStages = (EnableAes256 ? Aes256Rounds : Aes128Rounds) - 1;
  localparam int unsigned LastStage = NumStages - 1;
  localparam int unsigned ShortEntry = NumStages - (Aes128Rounds - 1);

  typedef logic [NumBlocks-1:0][BlockWidth-1:0] blocks_t;

  function automatic logic [7:0] round_constant(input int index);
    logic [7:0] value;
    value = 8'h01;
    for (int step = 1; step < index; step++) begin
      value = {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
    end
    return value;
  endfunction

  // rcon of the key step beside a round, found from the key that the forward
  // schedule makes in that step, or that the inverse step undoes
  function automatic logic [7:0] long_rcon(input int round, input bit inverse);
    int key_index;
    key_index = inverse ? Aes256Rounds + 1 - round : round + 1;
    return (key_index % 2 == 0) ? round_constant(key_index / 2) : 8'h00;
  endfunction

  function automatic logic [7:0] short_rcon(input int round, input bit inverse);
    if (round < 1) return 8'h00;
    return round_constant(inverse ? Aes128Rounds - round : round + 1);
  endfunction

  // ieee 1619 little-endian multiply by alpha
  function automatic logic [BlockWidth-1:0] tweak_power(input logic [BlockWidth-1:0] tweak,
                                                        input int unsigned power);
    logic [BlockWidth-1:0] value;
    value = tweak;
    for (int unsigned step = 0; step < power; step++) begin
      value = {value[BlockWidth-2:0], 1'b0}
              ^ {{(BlockWidth - 8) {1'b0}}, value[BlockWidth-1] ? 8'h87 : 8'h00};
    end
    return value;
  endfunction

  logic start_long;
  logic [BlockWidth-1:0] white_key, first_round_key, white_tweak;
  logic [BlockWidth-1:0] entry_key;
  logic [7:0] first_rcon;
  blocks_t white_state, first_state;

  logic [NumStages-1:0] valid_q, inverse_q, aes256_q, enter, load;
  blocks_t state_q[NumStages];
  logic [BlockWidth-1:0] key_q[NumStages];
  logic [BlockWidth-1:0] other_q[NumStages];
  logic [BlockWidth-1:0] tweak_q[NumStages];
  logic [TagWidth-1:0] tag_q[NumStages];

  blocks_t round_state[LastStage];
  logic [BlockWidth-1:0] round_key[LastStage];

  // whitening
  assign start_long  = EnableAes256 && start_aes256_i;
  assign white_key   = start_key_i[BlockWidth-1:0];
  assign white_tweak = EnableTweak ? start_tweak_i : '0;

  for (genvar block = 0; block < NumBlocks; block++) begin : gen_white
    assign white_state[block] = start_blocks_i[block] ^ tweak_power(white_tweak, block) ^ white_key;
  end

  // the key store keeps the key of round 1 beside the whitening key
  assign first_round_key = start_key_i[KeyBits-1:BlockWidth];

  // first round in the entry cycle, so the entry stage holds round 1's result
  // and the key of round 2
  for (genvar block = 0; block < NumBlocks; block++) begin : gen_first_round
    ang_aes_round #(
      .FinalRound(1'b0),
      .EnableInverse(EnableInverse)
    ) u_round (
      .inverse_i(start_inverse_i),
      .state_i(white_state[block]),
      .round_key_i(first_round_key),
      .state_o(first_state[block])
    );
  end

  always_comb begin
    if (start_long) first_rcon = start_inverse_i ? long_rcon(1, 1'b1) : long_rcon(1, 1'b0);
    else first_rcon = start_inverse_i ? short_rcon(1, 1'b1) : short_rcon(1, 1'b0);
  end

  ang_aes_key_step #(
    .EnableInverse(EnableInverse),
    .EnableAes256 (EnableAes256)
  ) u_first_key_step (
    .inverse_i(start_inverse_i),
    .aes256_i(start_long),
    .rotate_i(|first_rcon),
    .rcon_i(first_rcon),
    .current_i(first_round_key),
    .other_i(white_key),
    .next_o(entry_key)
  );

  // stage entry
  for (genvar stage = 0; stage < NumStages; stage++) begin : gen_entry
    localparam bit LongHere = stage == 0;
    localparam bit ShortHere = stage == ShortEntry;
    assign enter[stage] = start_valid_i && ((LongHere && start_long) || (ShortHere && !start_long));
    if (stage == 0) begin : gen_first
      assign load[stage] = enter[stage];
    end else begin : gen_next
      assign load[stage] = enter[stage] || valid_q[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= load;
  end

  // stage registers
  for (genvar stage = 0; stage < NumStages; stage++) begin : gen_stage_q
    if (stage == 0) begin : gen_first
      always_ff @(posedge clk_i) begin
        if (load[stage]) begin
          inverse_q[stage] <= start_inverse_i;
          aes256_q[stage] <= start_long;
          state_q[stage] <= first_state;
          key_q[stage] <= entry_key;
          tag_q[stage] <= start_tag_i;
        end
      end
    end else begin : gen_next
      always_ff @(posedge clk_i) begin
        if (load[stage]) begin
          if (enter[stage]) begin
            inverse_q[stage] <= start_inverse_i;
            aes256_q[stage] <= start_long;
            state_q[stage] <= first_state;
            key_q[stage] <= entry_key;
            tag_q[stage] <= start_tag_i;
          end else begin
            inverse_q[stage] <= inverse_q[stage-1];
            aes256_q[stage] <= aes256_q[stage-1];
            state_q[stage] <= round_state[stage-1];
            key_q[stage] <= round_key[stage-1];
            tag_q[stage] <= tag_q[stage-1];
          end
        end
      end
    end
  end

  if (EnableAes256) begin : gen_other
    for (genvar stage = 0; stage < NumStages; stage++) begin : gen_stage
      if (stage == 0) begin : gen_first
        always_ff @(posedge clk_i) begin
          if (load[stage]) other_q[stage] <= first_round_key;
        end
      end else begin : gen_next
        always_ff @(posedge clk_i) begin
          if (load[stage]) other_q[stage] <= enter[stage] ? first_round_key : key_q[stage-1];
        end
      end
    end
  end else begin : gen_no_other
    for (genvar stage = 0; stage < NumStages; stage++) begin : gen_stage
      assign other_q[stage] = '0;
    end
  end

  if (EnableTweak) begin : gen_tweak
    for (genvar stage = 0; stage < NumStages; stage++) begin : gen_stage
      if (stage == 0) begin : gen_first
        always_ff @(posedge clk_i) begin
          if (load[stage]) tweak_q[stage] <= white_tweak;
        end
      end else begin : gen_next
        always_ff @(posedge clk_i) begin
          if (load[stage]) tweak_q[stage] <= enter[stage] ? white_tweak : tweak_q[stage-1];
        end
      end
    end
  end else begin : gen_no_tweak
    logic [BlockWidth-1:0] unused_tweak;
    assign unused_tweak = start_tweak_i;
    for (genvar stage = 0; stage < NumStages; stage++) begin : gen_stage
      assign tweak_q[stage] = '0;
    end
  end

  // full rounds with the next round key beside them
  for (genvar stage = 0; stage < LastStage; stage++) begin : gen_round
    localparam int Round = stage + 2;
    localparam int ShortRound = Round - int'(ShortEntry);
    localparam logic [7:0] LongForwardRcon = long_rcon(Round, 1'b0);
    localparam logic [7:0] LongInverseRcon = long_rcon(Round, 1'b1);
    localparam logic [7:0] ShortForwardRcon = short_rcon(ShortRound, 1'b0);
    localparam logic [7:0] ShortInverseRcon = short_rcon(ShortRound, 1'b1);

    logic rotate;
    logic [7:0] rcon;

    for (genvar block = 0; block < NumBlocks; block++) begin : gen_block
      ang_aes_round #(
        .FinalRound(1'b0),
        .EnableInverse(EnableInverse)
      ) u_round (
        .inverse_i(inverse_q[stage]),
        .state_i(state_q[stage][block]),
        .round_key_i(key_q[stage]),
        .state_o(round_state[stage][block])
      );
    end

    // rcon is zero exactly on the aes-256 steps without a word rotation
    always_comb begin
      if (aes256_q[stage]) rcon = inverse_q[stage] ? LongInverseRcon : LongForwardRcon;
      else rcon = inverse_q[stage] ? ShortInverseRcon : ShortForwardRcon;
    end

    assign rotate = |rcon;

    ang_aes_key_step #(
      .EnableInverse(EnableInverse),
      .EnableAes256 (EnableAes256)
    ) u_key_step (
      .inverse_i(inverse_q[stage]),
      .aes256_i(aes256_q[stage]),
      .rotate_i(rotate),
      .rcon_i(rcon),
      .current_i(key_q[stage]),
      .other_i(other_q[stage]),
      .next_o(round_key[stage])
    );
  end

  // last round, with post-whitening folded into its key
  for (genvar block = 0; block < NumBlocks; block++) begin : gen_final
    ang_aes_round #(
      .FinalRound(1'b1),
      .EnableInverse(EnableInverse)
    ) u_round (
      .inverse_i(inverse_q[LastStage]),
      .state_i(state_q[LastStage][block]),
      .round_key_i(key_q[LastStage] ^ tweak_power(tweak_q[LastStage], block)),
      .state_o(done_blocks_o[block])
    );
  end

  // the last stage has no key step, so its size bit goes unread
  logic unused_last_aes256;
  assign unused_last_aes256 = aes256_q[LastStage];

  assign done_valid_o = valid_q[LastStage];
  assign done_tag_o = tag_q[LastStage];

  `ANG_ASSERT_KNOWN(start_valid_known, start_valid_i)
  `ANG_ASSERT_KNOWN(stage_valid_known, valid_q)
  `ANG_ASSERT(start_key_known, start_valid_i |-> !$isunknown(start_key_i))

  if (EnableAes256) begin : gen_entry_check
    `ANG_ASSERT(short_entry_free, start_valid_i && !start_long |-> !valid_q[ShortEntry-1])
  end

endmodule
