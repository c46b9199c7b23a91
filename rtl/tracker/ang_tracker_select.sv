`include "ang_assert.svh"

// field of the one entry named by a one-hot select, as an and-or tree, so
// that each select bit drives only its own entry's bits
module ang_tracker_select #(
    parameter int unsigned Num   = 2,
    parameter int unsigned Width = 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic [  Num-1:0]            select_i,
    input  logic [  Num-1:0][Width-1:0] data_i,
    output logic [Width-1:0]            data_o
);

  always_comb begin
    data_o = '0;
    for (int unsigned i = 0; i < Num; i++) data_o = data_o | (data_i[i] & {Width{select_i[i]}});
  end

  `ANG_ASSERT_ONEHOT0(select_onehot, select_i)

endmodule
