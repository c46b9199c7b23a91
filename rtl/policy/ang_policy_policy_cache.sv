`include "ang_assert.svh"

module ang_policy_policy_cache
  import ang_pkg::*;
  import ang_policy_pkg::*;
#(
  parameter bit EnableTree   = 1'b1,
  parameter bit EnableAes256 = 1'b1
) (
  input logic clk_i,
  input logic rst_ni,

  input logic [NumKeys-1:0] key_valid_i,
  input logic [NumKeys-1:0] key_aes256_i,
  input logic [NumKeys-1:0] key_retiring_i,
  input logic [NumKeys-1:0] contained_i,

  input  logic       [KeyIdWidth-1:0] lookup_key_i,
  input  page_mode_e                  lookup_mode_i,
  output logic                        lookup_hit_o,
  output err_type_e                   lookup_fault_o,
  output logic                        lookup_aes256_o,
  output logic                        lookup_contain_o,

  input  logic                     install_valid_i,
  input  logic    [KeyIdWidth-1:0] install_key_i,
  input  policy_t                  install_policy_i,
  output logic                     install_written_o,

  input logic                  inval_valid_i,
  input logic                  inval_all_i,
  input logic [KeyIdWidth-1:0] inval_key_i
);

  localparam int unsigned Num = PolicyCacheEntries;

  logic [Num-1:0] valid_d, valid_q, usable_q;
  logic [KeyIdWidth-1:0] key_q[Num];
  policy_t policy_q[Num];
  err_type_e fault_q[Num][NumModes];
  logic [Num-1:0] aes256_q;
  logic [PolicyIdxWidth-1:0] victim_q;

  // installs take an empty entry first, then round robin
  logic [Num-1:0] present, write;
  logic [PolicyIdxWidth-1:0] target;
  logic covered, any_empty;

  assign covered   = inval_valid_i && (inval_all_i || (inval_key_i == install_key_i));
  assign any_empty = (valid_q != '1);

  always_comb begin
    for (int unsigned e = 0; e < Num; e++) begin
      present[e] = valid_q[e] && (key_q[e] == install_key_i);
    end
    target = victim_q;
    for (int e = Num - 1; e >= 0; e--) begin
      if (!valid_q[e]) target = PolicyIdxWidth'(e);
    end
    write = '0;
    if (install_valid_i && !covered && (present == '0)) write[target] = 1'b1;
  end

  assign install_written_o = (write != '0);

  always_comb begin
    valid_d = valid_q | write;
    if (inval_valid_i) begin
      for (int unsigned e = 0; e < Num; e++) begin
        if (inval_all_i || (key_q[e] == inval_key_i)) valid_d[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      victim_q <= '0;
      for (int unsigned e = 0; e < Num; e++) begin
        key_q[e] <= '0;
        policy_q[e] <= '0;
      end
    end else begin
      valid_q <= valid_d;
      if (install_written_o && !any_empty) victim_q <= victim_q + 1'b1;
      for (int unsigned e = 0; e < Num; e++) begin
        if (write[e]) begin
          key_q[e] <= install_key_i;
          policy_q[e] <= install_policy_i;
        end
      end
    end
  end

  // checks are worked out per entry and mode a cycle ahead of the lookup, so
  // an entry serves hits only once its checks have caught up with a write
  key_state_t entry_key[Num];

  always_comb begin
    for (int unsigned e = 0; e < Num; e++) begin
      entry_key[e] = '{
          valid: key_valid_i[key_q[e]],
          retiring: key_retiring_i[key_q[e]],
          aes256: key_aes256_i[key_q[e]],
          contained: contained_i[key_q[e]]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usable_q <= '0;
      aes256_q <= '0;
      for (int unsigned e = 0; e < Num; e++) begin
        for (int unsigned m = 0; m < NumModes; m++) fault_q[e][m] <= ErrNone;
      end
    end else begin
      usable_q <= valid_d & ~write;
      for (int unsigned e = 0; e < Num; e++) begin
        aes256_q[e] <= entry_key[e].aes256;
        for (int unsigned m = 0; m < NumModes; m++) begin
          fault_q[e][m] <=
              policy_fault(policy_q[e], page_mode_e'(m), entry_key[e], EnableTree, EnableAes256);
        end
      end
    end
  end

  // lookup
  logic [Num-1:0] match;

  always_comb begin
    logic [3:0] fault_bits;
    fault_bits = '0;
    lookup_aes256_o = 1'b0;
    lookup_contain_o = 1'b0;
    for (int unsigned e = 0; e < Num; e++) begin
      match[e] = usable_q[e] && (key_q[e] == lookup_key_i);
      if (match[e]) begin
        fault_bits |= fault_q[e][lookup_mode_i];
        lookup_aes256_o |= aes256_q[e];
        lookup_contain_o |= policy_q[e].contain;
      end
    end
    lookup_hit_o   = (match != '0);
    lookup_fault_o = err_type_e'(fault_bits);
  end

  `ANG_ASSERT(policy_hit_unique, $onehot0(match))
  `ANG_ASSERT(policy_write_onehot, $onehot0(write))
  `ANG_ASSERT(policy_no_duplicate_install, install_written_o |-> (present == '0))
  `ANG_ASSERT(policy_usable_valid, (usable_q & ~valid_q) == '0)
  `ANG_ASSERT_KNOWN(policy_install_known, install_valid_i)

endmodule
