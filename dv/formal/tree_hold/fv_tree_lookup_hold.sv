module fv_tree_lookup_hold
  import ang_pkg::*;
  import ang_tree_pkg::*;
#(
    localparam int unsigned Sets = 2,
    localparam int unsigned SetWidth = 1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        valid_i,
    input pipe_op_t                                    op_i,
    input logic                                        tree_tag_i,
    input logic                                        mac_tag_i,
    input logic        [SetWidth-1:0]                  tree_set_i,
    input logic        [SetWidth-1:0]                  mac_set_i,
    input logic        [    Ways-1:0][MetaIdWidth-1:0] tree_tags_i,
    input tree_state_t [    Sets-1:0][       Ways-1:0] tree_state_i,
    input logic        [    Sets-1:0][   WayWidth-1:0] tree_victim_ptr_i,
    input logic        [    Ways-1:0][MetaIdWidth-1:0] mac_tags_i,
    input mac_state_t  [    Sets-1:0][       Ways-1:0] mac_state_i,
    input logic        [    Sets-1:0][   WayWidth-1:0] mac_victim_ptr_i,
    input logic        [    Ways-1:0]                  tree_held_i,
    input logic        [    Ways-1:0]                  mac_held_i,
    input logic                                        tree_skip_i,
    input logic                                        mac_skip_i
);

  logic [Ways-1:0] tree_match;
  logic tree_hit;
  logic [WayWidth-1:0] tree_way;
  logic [WayWidth-1:0] tree_victim;
  logic tree_read;
  logic [WayWidth-1:0] tree_read_way;
  logic [Ways-1:0] mac_match;
  logic mac_hit;
  logic [WayWidth-1:0] mac_way;
  logic [WayWidth-1:0] mac_victim;
  logic mac_read;
  logic [WayWidth-1:0] mac_read_way;

  ang_tree_pipe_lookup #(
      .Sets(Sets)
  ) u_lookup (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (valid_i),
      .op_i             (op_i),
      .tree_tag_i       (tree_tag_i),
      .mac_tag_i        (mac_tag_i),
      .tree_set_i       (tree_set_i),
      .mac_set_i        (mac_set_i),
      .tree_tags_i      (tree_tags_i),
      .tree_state_i     (tree_state_i),
      .tree_victim_ptr_i(tree_victim_ptr_i),
      .mac_tags_i       (mac_tags_i),
      .mac_state_i      (mac_state_i),
      .mac_victim_ptr_i (mac_victim_ptr_i),
      .tree_held_i      (tree_held_i),
      .mac_held_i       (mac_held_i),
      .tree_skip_i      (tree_skip_i),
      .mac_skip_i       (mac_skip_i),
      .tree_match_o     (tree_match),
      .tree_hit_o       (tree_hit),
      .tree_way_o       (tree_way),
      .tree_victim_o    (tree_victim),
      .tree_read_o      (tree_read),
      .tree_read_way_o  (tree_read_way),
      .mac_match_o      (mac_match),
      .mac_hit_o        (mac_hit),
      .mac_way_o        (mac_way),
      .mac_victim_o     (mac_victim),
      .mac_read_o       (mac_read),
      .mac_read_way_o   (mac_read_way)
  );

  // ways that an install or fill may take: empty, or neither held nor
  // parent of a cached line (tree), or neither held nor filling (mac)
  logic [Ways-1:0] tree_free, tree_fit, mac_free, mac_fit;
  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      tree_free[way] = !tree_state_i[tree_set_i][way].valid;
      tree_fit[way] = tree_free[way]
          || (!tree_held_i[way] && tree_state_i[tree_set_i][way].children == '0);
      mac_free[way] = !mac_state_i[mac_set_i][way].valid;
      mac_fit[way] = mac_free[way] || (!mac_held_i[way] && !mac_state_i[mac_set_i][way].filling);
    end
  end

  // the victim is a way that may be taken whenever there is one, and an
  // empty way whenever there is one
  always_comb begin
    if (op_i.kind != PipeEvict) begin
      if (tree_fit != '0) assert (tree_fit[tree_victim]);
      if (tree_free != '0) assert (tree_free[tree_victim]);
    end
    if (mac_fit != '0) assert (mac_fit[mac_victim]);
    if (mac_free != '0) assert (mac_free[mac_victim]);
    cover (op_i.kind == PipeInstall && tree_held_i != '0 && tree_fit != '1 && tree_fit != '0);
  end

endmodule
