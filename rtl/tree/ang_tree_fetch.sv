`include "ang_assert.svh"

module ang_tree_fetch
  import ang_pkg::*;
  import ang_tree_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input level_bases_t bases_i,

  // the next mshr read, and its line in the failed-write-back buffer
  input  logic                        issue_valid_i,
  output logic                        issue_ready_o,
  input  meta_id_t                    issue_line_i,
  input  logic     [MshrIdxWidth-1:0] issue_idx_i,
  input  logic                        fwb_hit_i,
  input  logic     [   DataWidth-1:0] fwb_data_i,

  // metadata reads
  output logic        meta_rd_req_valid_o,
  input  logic        meta_rd_req_ready_i,
  output mem_rd_req_t meta_rd_req_o,
  input  logic        meta_rd_rsp_valid_i,
  input  mem_rd_rsp_t meta_rd_rsp_i,

  // fetched lines, from memory or from the buffer
  output logic                    fill_valid_o,
  output logic [MshrIdxWidth-1:0] fill_idx_o,
  output logic [   DataWidth-1:0] fill_data_o,
  output logic                    fill_err_o
);

  // a fetch of a line held in the buffer is answered from it, in a cycle
  // without a memory answer
  logic fwb_fill_q;
  logic [MshrIdxWidth-1:0] fwb_fill_idx_q;
  logic [DataWidth-1:0] fwb_fill_data_q;
  logic fwb_fill_take;

  assign fwb_fill_take = fwb_fill_q && !meta_rd_rsp_valid_i;
  assign fill_valid_o = meta_rd_rsp_valid_i || fwb_fill_take;
  assign fill_idx_o = meta_rd_rsp_valid_i ? MshrIdxWidth'(meta_rd_rsp_i.tag) : fwb_fill_idx_q;
  assign fill_data_o = meta_rd_rsp_valid_i ? meta_rd_rsp_i.data : fwb_fill_data_q;
  assign fill_err_o = meta_rd_rsp_valid_i && meta_rd_rsp_i.err;

  // metadata reads leave from a register, each with its fill room already held
  logic rd_valid_q;
  mem_rd_req_t rd_q;
  logic fwb_issue_hit;
  assign issue_ready_o = (!rd_valid_q || meta_rd_req_ready_i) && !fwb_fill_q;

  // a mac line held in the buffer is still read from memory, and its fill
  // takes the held fields
  assign fwb_issue_hit = fwb_hit_i && !issue_line_i.is_mac;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_q <= '0;
      fwb_fill_q <= 1'b0;
      fwb_fill_idx_q <= '0;
    end else begin
      if (fwb_fill_take) fwb_fill_q <= 1'b0;
      if (issue_ready_o) begin
        rd_valid_q <= issue_valid_i && !fwb_issue_hit;
        rd_q.tag   <= EngineTagWidth'(issue_idx_i);
        rd_q.line  <= meta_line(issue_line_i, bases_i);
        if (issue_valid_i && fwb_issue_hit) begin
          fwb_fill_q <= 1'b1;
          fwb_fill_idx_q <= issue_idx_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_ready_o && issue_valid_i && fwb_issue_hit) fwb_fill_data_q <= fwb_data_i;
  end

  assign meta_rd_req_valid_o = rd_valid_q;
  assign meta_rd_req_o = rd_q;

  `ANG_ASSERT_HANDSHAKE(tree_meta_rd, meta_rd_req_valid_o, meta_rd_req_ready_i, meta_rd_req_o)
  `ANG_ASSERT_KNOWN(fetch_fill_valid_known, fill_valid_o)

endmodule
