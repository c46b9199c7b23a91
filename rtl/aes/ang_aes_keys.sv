`include "ang_assert.svh"

module ang_aes_keys
  import ang_pkg::*;
#(
  parameter bit EnableAes256 = 1'b1,
  localparam int unsigned KeyBits = 2 * BlockWidth
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              key_load_valid_i,
  output logic                              key_load_ready_o,
  input  key_load_t                         key_load_i,
  input  logic                              key_zero_valid_i,
  output logic                              key_zero_ready_o,
  input  logic      [       KeyIdWidth-1:0] key_zero_id_i,
  input  logic                              integrity_key_write_i,
  input  logic      [IntegrityKeyWidth-1:0] integrity_key_i,
  output logic                              sweep_done_o,
  output logic      [          NumKeys-1:0] key_long_o,
  input  logic                              data_read_i,
  input  logic      [       KeyIdWidth-1:0] data_read_id_i,
  output logic      [          KeyBits-1:0] data_key_o,
  output logic      [          KeyBits-1:0] decrypt_key_o,
  output logic                              data_long_o,
  input  logic                              tweak_read_i,
  input  logic      [       KeyIdWidth-1:0] tweak_read_id_i,
  output logic      [          KeyBits-1:0] tweak_key_o,
  output logic      [          KeyBits-1:0] integrity_key_o
);

  localparam int unsigned DataWordWidth = 2 * KeyBits;
  localparam int unsigned StepWidth = 4;
  localparam logic [StepWidth-1:0] LastShortStep = StepWidth'(Aes128Rounds - 1);
  localparam logic [StepWidth-1:0] LastLongStep = StepWidth'(Aes256Rounds - 2);

  // last round key of the all-zero aes-128 key, so a cleared slot decrypts as it encrypts
  localparam logic [BlockWidth-1:0] ZeroKeyLastRound = 128'h8e188f6fcf51e92311e2923ecb5befb4;

  typedef enum logic [1:0] {
    WriteNone,
    WriteClear,
    WriteLoad
  } write_kind_e;

  // reset sweep
  logic sweep_active_q;
  logic [KeyIdWidth-1:0] sweep_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q <= 1'b1;
      sweep_slot_q   <= '0;
    end else if (sweep_active_q) begin
      sweep_slot_q <= sweep_slot_q + 1'b1;
      if (sweep_slot_q == KeyIdWidth'(NumKeys - 1)) sweep_active_q <= 1'b0;
    end
  end

  assign sweep_done_o = !sweep_active_q;

  // load and expansion to the decryption start key
  logic load_fire, load_busy_q, load_long_q, load_last, load_rotate;
  logic [ StepWidth-1:0] load_step_q;
  logic [KeyIdWidth-1:0] load_id_q;
  logic [KeyBits-1:0] load_data_key_q, load_tweak_key_q;
  logic [BlockWidth-1:0] data_first_q, tweak_first_q;
  logic [BlockWidth-1:0] expand_current_q, expand_other_q, expand_next;
  logic [7:0] rcon_q;

  assign key_load_ready_o = sweep_done_o && !load_busy_q;
  assign load_fire = key_load_valid_i && key_load_ready_o;

  // aes-256 rotates on every other step, starting with the first
  assign load_rotate = !load_long_q || !load_step_q[0];
  assign load_last = load_busy_q && (load_step_q == (load_long_q ? LastLongStep : LastShortStep));

  ang_aes_key_step #(
    .EnableInverse(1'b0),
    .EnableAes256 (EnableAes256)
  ) u_expand_step (
    .inverse_i(1'b0),
    .aes256_i(load_long_q),
    .rotate_i(load_rotate),
    .rcon_i(load_rotate ? rcon_q : 8'h00),
    .current_i(expand_current_q),
    .other_i(expand_other_q),
    .next_o(expand_next)
  );

  logic load_long_in;
  logic [BlockWidth-1:0] load_second_in, load_tweak_second_in;

  if (EnableAes256) begin : gen_load_aes256
    assign load_long_in = key_load_i.aes256;
    assign load_second_in = key_load_i.data_key[2*BlockWidth-1:BlockWidth];
    assign load_tweak_second_in = key_load_i.tweak_key[2*BlockWidth-1:BlockWidth];
  end else begin : gen_load_aes128
    logic [2*(KeyWidth-BlockWidth):0] unused_load_bits;
    assign unused_load_bits = {
      key_load_i.aes256,
      key_load_i.data_key[KeyWidth-1:BlockWidth],
      key_load_i.tweak_key[KeyWidth-1:BlockWidth]
    };
    assign load_long_in = 1'b0;
    assign load_second_in = '0;
    assign load_tweak_second_in = '0;
  end

  // round key 1 of an aes-128 tweak key, stored beside round key 0
  logic [BlockWidth-1:0] tweak_first_round;

  ang_aes_key_step #(
    .EnableInverse(1'b0),
    .EnableAes256 (1'b0)
  ) u_tweak_step (
    .inverse_i(1'b0),
    .aes256_i(1'b0),
    .rotate_i(1'b1),
    .rcon_i(8'h01),
    .current_i(load_tweak_key_q[BlockWidth-1:0]),
    .other_i(load_tweak_key_q[BlockWidth-1:0]),
    .next_o(tweak_first_round)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_busy_q <= 1'b0;
      load_step_q <= '0;
      load_id_q <= '0;
      load_long_q <= 1'b0;
      rcon_q <= 8'h01;
    end else if (load_fire) begin
      load_busy_q <= 1'b1;
      load_step_q <= '0;
      load_id_q <= key_load_i.key_id;
      load_long_q <= load_long_in;
      rcon_q <= 8'h01;
    end else if (load_busy_q) begin
      load_step_q <= load_step_q + 1'b1;
      if (load_last) load_busy_q <= 1'b0;
      if (load_rotate) rcon_q <= {rcon_q[6:0], 1'b0} ^ (rcon_q[7] ? 8'h1b : 8'h00);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_fire) begin
      load_data_key_q  <= {load_second_in, key_load_i.data_key[BlockWidth-1:0]};
      load_tweak_key_q <= {load_tweak_second_in, key_load_i.tweak_key[BlockWidth-1:0]};
      expand_other_q   <= key_load_i.data_key[BlockWidth-1:0];
      expand_current_q <= load_long_in ? load_second_in : key_load_i.data_key[BlockWidth-1:0];
    end else if (load_busy_q) begin
      expand_other_q   <= expand_current_q;
      expand_current_q <= expand_next;
      // the first step of an aes-128 expansion makes round key 1. it goes to
      // registers of its own, because the hold buffers that the layout puts
      // on the port-fed key registers would lengthen the key step.
      if (!load_long_q && (load_step_q == '0)) begin
        data_first_q  <= expand_next;
        tweak_first_q <= tweak_first_round;
      end
    end
  end

  // zeroization
  logic zero_fire;

  assign key_zero_ready_o = sweep_done_o && !load_busy_q;
  assign zero_fire = key_zero_valid_i && key_zero_ready_o;

  // slot writes, a cleared slot holding the round keys 1 and 9 of the
  // all-zero aes-128 key beside round keys 0 and 10
  localparam logic [BlockWidth-1:0] ZeroKeyFirstRound = 128'h63636362636363626363636263636362;
  localparam logic [BlockWidth-1:0] ZeroKeyNinthRound = 128'h4149664cdeb37b1ddab97d8ae2d8d4b1;

  write_kind_e write_kind;
  logic [KeyIdWidth-1:0] write_slot;
  logic [DataWordWidth-1:0] data_write_word;
  logic [KeyBits-1:0] tweak_write_word;

  always_comb begin
    write_kind = WriteNone;
    write_slot = '0;
    if (sweep_active_q) begin
      write_kind = WriteClear;
      write_slot = sweep_slot_q;
    end else if (load_last) begin
      write_kind = WriteLoad;
      write_slot = load_id_q;
    end else if (zero_fire) begin
      write_kind = WriteClear;
      write_slot = key_zero_id_i;
    end
  end

  // every start key holds the first two round keys of its direction, round
  // key 0 in the low half, so the first pipeline stage needs no key step
  // before its round
  always_comb begin
    if (write_kind == WriteLoad) begin
      data_write_word  = {expand_current_q, expand_next, load_data_key_q};
      tweak_write_word = load_tweak_key_q;
      if (!load_long_q) begin
        data_write_word[KeyBits-1:BlockWidth]  = data_first_q;
        tweak_write_word[KeyBits-1:BlockWidth] = tweak_first_q;
      end
    end else begin
      data_write_word  = {ZeroKeyNinthRound, ZeroKeyLastRound, ZeroKeyFirstRound, BlockWidth'(0)};
      tweak_write_word = {ZeroKeyFirstRound, BlockWidth'(0)};
    end
  end

  ang_ram_1r1w #(
    .Depth(NumKeys),
    .Width(DataWordWidth)
  ) u_data_ram (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .read_en_i(data_read_i),
    .read_addr_i(data_read_id_i),
    .read_data_o({decrypt_key_o, data_key_o}),
    .write_en_i(write_kind != WriteNone),
    .write_addr_i(write_slot),
    .write_data_i(data_write_word),
    .write_mask_i({DataWordWidth{1'b1}})
  );

  ang_ram_1r1w #(
    .Depth(NumKeys),
    .Width(KeyBits)
  ) u_tweak_ram (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .read_en_i(tweak_read_i),
    .read_addr_i(tweak_read_id_i),
    .read_data_o(tweak_key_o),
    .write_en_i(write_kind != WriteNone),
    .write_addr_i(write_slot),
    .write_data_i(tweak_write_word),
    .write_mask_i({KeyBits{1'b1}})
  );

  // key sizes in flops, read at issue
  if (EnableAes256) begin : gen_key_long
    logic [NumKeys-1:0] key_long_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) key_long_q <= '0;
      else if (write_kind != WriteNone)
        key_long_q[write_slot] <= (write_kind == WriteLoad) && load_long_q;
    end

    assign key_long_o = key_long_q;

    // the size of the slot of a data read, one cycle later as the key ram
    // returns its word, from registers alone. a slot written in the read
    // cycle gives its old size, as the ram gives its old word.
    logic [KeyIdWidth-1:0] read_id_q, wrote_slot_q;
    logic wrote_q, wrote_long_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) wrote_q <= 1'b0;
      else wrote_q <= write_kind != WriteNone;
    end

    always_ff @(posedge clk_i) begin
      if (data_read_i) read_id_q <= data_read_id_i;
      wrote_slot_q <= write_slot;
      wrote_long_q <= key_long_q[write_slot];
    end

    assign data_long_o = (wrote_q && (wrote_slot_q == read_id_q)) ? wrote_long_q
                                                                  : key_long_q[read_id_q];
  end else begin : gen_no_key_long
    assign key_long_o  = '0;
    assign data_long_o = 1'b0;
  end

  // integrity key, an aes-128 key held with its round key 1
  logic [IntegrityKeyWidth-1:0] integrity_key_q, integrity_first_q, integrity_first_round;

  ang_aes_key_step #(
    .EnableInverse(1'b0),
    .EnableAes256 (1'b0)
  ) u_integrity_step (
    .inverse_i(1'b0),
    .aes256_i(1'b0),
    .rotate_i(1'b1),
    .rcon_i(8'h01),
    .current_i(integrity_key_i),
    .other_i(integrity_key_i),
    .next_o(integrity_first_round)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      integrity_key_q   <= '0;
      integrity_first_q <= ZeroKeyFirstRound;
    end else if (integrity_key_write_i) begin
      integrity_key_q   <= integrity_key_i;
      integrity_first_q <= integrity_first_round;
    end
  end

  assign integrity_key_o = {integrity_first_q, integrity_key_q};

  `ANG_ASSERT_HANDSHAKE(key_load, key_load_valid_i, key_load_ready_o, key_load_i)
  `ANG_ASSERT_HANDSHAKE(key_zero, key_zero_valid_i, key_zero_ready_o, key_zero_id_i)
  `ANG_ASSERT(load_after_sweep, load_fire |-> sweep_done_o)
  `ANG_ASSERT(zero_after_sweep, zero_fire |-> sweep_done_o)
  `ANG_ASSERT(read_after_sweep, data_read_i || tweak_read_i |-> sweep_done_o)
  `ANG_ASSERT(zero_not_during_load, zero_fire |-> !load_busy_q)
  `ANG_ASSERT_KNOWN(load_busy_known, load_busy_q)
  `ANG_ASSERT_INIT(integrity_key_block, IntegrityKeyWidth == BlockWidth)

endmodule
