`include "ang_assert.svh"

module ang_regs_keys
  import ang_pkg::*;
  import ang_regs_pkg::*;
#(
  parameter bit EnableAes256 = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,

  // register writes
  input logic [     ApbDataWidth-1:0] write_data_i,
  input logic [                  3:0] write_strb_i,
  input logic [         KeyWords-1:0] k1_write_i,
  input logic [         KeyWords-1:0] k2_write_i,
  input logic [IntegrityKeyWords-1:0] ikey_write_i,
  input logic                         key_ctrl_write_i,
  input logic                         ikey_ctrl_write_i,

  // key unit
  output logic                              key_load_valid_o,
  input  logic                              key_load_ready_i,
  output key_load_t                         key_load_o,
  output logic                              integrity_key_valid_o,
  input  logic                              integrity_key_ready_i,
  output logic      [IntegrityKeyWidth-1:0] integrity_key_o,
  input  logic                              hash_key_ready_i,

  // retirement steps from the command engine
  input logic                  retire_start_i,
  input logic                  retire_invalidate_i,
  input logic                  retire_done_i,
  input logic [KeyIdWidth-1:0] retire_id_i,

  // slot state
  output logic [NumKeys-1:0] key_valid_o,
  output logic [NumKeys-1:0] key_aes256_o,
  output logic [NumKeys-1:0] key_retiring_o,
  output logic [NumKeys-1:0] key_retired_o,
  output logic               load_busy_o,
  output logic               load_error_o,
  output logic               ikey_valid_o,
  output logic               ikey_busy_o,
  output logic               ikey_error_o
);

  localparam int unsigned StagedWords = EnableAes256 ? KeyWords : KeyWords / 2;
  localparam int unsigned StagedWidth = StagedWords * ApbDataWidth;

  typedef enum logic [1:0] {
    LoadIdle,
    LoadRequest,
    LoadExpand
  } load_state_e;

  typedef enum logic [1:0] {
    IkeyIdle,
    IkeyRequest,
    IkeyHash,
    IkeyValid
  } ikey_state_e;

  // control fields, unstrobed lanes read as zero
  logic load_bit, load_request, load_size, ikey_load_request;
  logic [KeyIdWidth-1:0] load_id;

  assign load_bit = write_strb_i[3] && write_data_i[31];
  assign load_request = key_ctrl_write_i && load_bit;
  assign load_id = write_strb_i[0] ? write_data_i[KeyIdWidth-1:0] : '0;
  assign load_size = write_strb_i[1] && write_data_i[8];
  assign ikey_load_request = ikey_ctrl_write_i && load_bit;

  // slot load
  load_state_e load_state_d, load_state_q;
  logic load_accept, load_fire;
  logic [NumKeys-1:0] key_valid_d, key_valid_q, key_size_d, key_size_q;
  logic [NumKeys-1:0] retiring_d, retiring_q, retired_d, retired_q;
  logic load_error_d, load_error_q;

  assign load_fire = key_load_valid_o && key_load_ready_i;
  assign load_accept = load_request && (load_state_q == LoadIdle) && !key_valid_q[load_id] &&
      !retiring_q[load_id] && (EnableAes256 || !load_size);

  always_comb begin
    load_state_d = load_state_q;
    unique case (load_state_q)
      LoadIdle: if (load_accept) load_state_d = LoadRequest;
      LoadRequest: if (load_fire) load_state_d = LoadExpand;
      LoadExpand: if (key_load_ready_i) load_state_d = LoadIdle;
      default: load_state_d = LoadIdle;
    endcase
  end

  always_comb begin
    load_error_d = load_error_q;
    if (load_request) load_error_d = !load_accept;
  end

  // slot vectors
  always_comb begin
    key_valid_d = key_valid_q;
    key_size_d  = key_size_q;
    retiring_d  = retiring_q;
    retired_d   = retired_q;

    // the key unit accepts no new load while it expands, so a ready in the
    // expansion state means the slot has been written
    if ((load_state_q == LoadExpand) && key_load_ready_i) begin
      key_valid_d[key_load_o.key_id] = 1'b1;
      key_size_d[key_load_o.key_id]  = key_load_o.aes256;
      retired_d[key_load_o.key_id]   = 1'b0;
    end

    if (retire_start_i) retiring_d[retire_id_i] = 1'b1;
    if (retire_invalidate_i) begin
      key_valid_d[retire_id_i] = 1'b0;
      key_size_d[retire_id_i]  = 1'b0;
    end
    if (retire_done_i) begin
      retiring_d[retire_id_i] = 1'b0;
      retired_d[retire_id_i]  = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_state_q <= LoadIdle;
      load_error_q <= 1'b0;
      key_valid_q <= '0;
      key_size_q <= '0;
      retiring_q <= '0;
      retired_q <= '0;
    end else begin
      load_state_q <= load_state_d;
      load_error_q <= load_error_d;
      key_valid_q <= key_valid_d;
      key_size_q <= key_size_d;
      retiring_q <= retiring_d;
      retired_q <= retired_d;
    end
  end

  // staging and the load register
  // Every write with LOAD set clears the staging words. The load register
  // keeps the key only until the key unit takes it.
  logic [StagedWords-1:0][ApbDataWidth-1:0] k1_q, k2_q;
  logic [StagedWidth-1:0] load_data_key_q, load_tweak_key_q;
  logic [KeyIdWidth-1:0] load_id_q;
  logic load_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k1_q <= '0;
      k2_q <= '0;
    end else if (load_request) begin
      k1_q <= '0;
      k2_q <= '0;
    end else begin
      for (int w = 0; w < StagedWords; w++) begin
        if (k1_write_i[w]) k1_q[w] <= merge_bytes(k1_q[w], write_data_i, write_strb_i);
        if (k2_write_i[w]) k2_q[w] <= merge_bytes(k2_q[w], write_data_i, write_strb_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_data_key_q <= '0;
      load_tweak_key_q <= '0;
      load_id_q <= '0;
      load_size_q <= 1'b0;
    end else if (load_accept) begin
      load_data_key_q <= k1_q;
      load_tweak_key_q <= k2_q;
      load_id_q <= load_id;
      load_size_q <= load_size;
    end else if (load_fire) begin
      load_data_key_q  <= '0;
      load_tweak_key_q <= '0;
    end
  end

  assign key_load_valid_o = (load_state_q == LoadRequest);
  assign key_load_o = '{
      key_id: load_id_q,
      aes256: load_size_q,
      data_key: KeyWidth'(load_data_key_q),
      tweak_key: KeyWidth'(load_tweak_key_q)
    };

  // the upper staging words exist only with AES-256
  if (!EnableAes256) begin : gen_no_upper_words
    logic [2*(KeyWords-StagedWords)-1:0] unused_upper_writes;
    assign unused_upper_writes = {
      k1_write_i[KeyWords-1:StagedWords], k2_write_i[KeyWords-1:StagedWords]
    };
  end

  // integrity key
  ikey_state_e ikey_state_d, ikey_state_q;
  logic ikey_accept, ikey_fire, ikey_error_q;
  logic [IntegrityKeyWords-1:0][ApbDataWidth-1:0] ikey_q;
  logic [IntegrityKeyWidth-1:0] ikey_load_q;

  assign ikey_accept = ikey_load_request && (ikey_state_q == IkeyIdle);
  assign ikey_fire   = integrity_key_valid_o && integrity_key_ready_i;

  always_comb begin
    ikey_state_d = ikey_state_q;
    unique case (ikey_state_q)
      IkeyIdle: if (ikey_accept) ikey_state_d = IkeyRequest;
      IkeyRequest: if (ikey_fire) ikey_state_d = IkeyHash;
      IkeyHash: if (hash_key_ready_i) ikey_state_d = IkeyValid;
      IkeyValid: ikey_state_d = IkeyValid;
      default: ikey_state_d = IkeyIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ikey_state_q <= IkeyIdle;
      ikey_error_q <= 1'b0;
    end else begin
      ikey_state_q <= ikey_state_d;
      if (ikey_load_request && !ikey_accept) ikey_error_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ikey_q <= '0;
    end else if (ikey_load_request) begin
      ikey_q <= '0;
    end else begin
      for (int w = 0; w < IntegrityKeyWords; w++) begin
        if (ikey_write_i[w]) ikey_q[w] <= merge_bytes(ikey_q[w], write_data_i, write_strb_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ikey_load_q <= '0;
    else if (ikey_accept) ikey_load_q <= ikey_q;
    else if (ikey_fire) ikey_load_q <= '0;
  end

  assign integrity_key_valid_o = (ikey_state_q == IkeyRequest);
  assign integrity_key_o = ikey_load_q;

  // outputs
  assign key_valid_o = key_valid_q;
  assign key_aes256_o = key_size_q & key_valid_q;
  assign key_retiring_o = retiring_q;
  assign key_retired_o = retired_q;
  assign load_busy_o = (load_state_q != LoadIdle);
  assign load_error_o = load_error_q;
  assign ikey_valid_o = (ikey_state_q == IkeyValid);
  assign ikey_busy_o = (ikey_state_q == IkeyRequest) || (ikey_state_q == IkeyHash);
  assign ikey_error_o = ikey_error_q;

  `ANG_ASSERT_HANDSHAKE(key_load, key_load_valid_o, key_load_ready_i, key_load_o)
  `ANG_ASSERT_HANDSHAKE(integrity_key, integrity_key_valid_o, integrity_key_ready_i,
                        integrity_key_o)
  `ANG_ASSERT(load_size_in_build, load_fire |-> EnableAes256 || !key_load_o.aes256)
  `ANG_ASSERT(load_slot_free, load_fire |-> !key_valid_q[key_load_o.key_id])
  `ANG_ASSERT(retire_not_loading, retire_invalidate_i |-> !load_busy_o)
  `ANG_ASSERT(retire_marked, retire_invalidate_i || retire_done_i |-> retiring_q[retire_id_i])
  `ANG_ASSERT(valid_not_retired, (key_valid_q & retired_q) == '0)
  `ANG_ASSERT(staging_cleared, load_request |=> (k1_q == '0) && (k2_q == '0))
  `ANG_ASSERT(ikey_staging_cleared, ikey_load_request |=> (ikey_q == '0))
  `ANG_ASSERT_KNOWN(key_write_known, {k1_write_i, k2_write_i, ikey_write_i, key_ctrl_write_i,
                                      ikey_ctrl_write_i})
  `ANG_ASSERT_KNOWN(retire_known, {retire_start_i, retire_invalidate_i, retire_done_i})

endmodule
