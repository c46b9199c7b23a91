`include "ang_assert.svh"

// single port, read data registered one cycle after a read. writes are whole
// words because the single-port macros have no write mask.
module ang_ram_1rw #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 256,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 enable_i,
  input  logic                 write_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     write_data_i,
  output logic [Width-1:0]     read_data_o
);

  localparam int unsigned TileWidth = 256;
  localparam int unsigned TileDepth = (Depth <= 64) ? 64 : 256;
  localparam int unsigned TileAddrWidth = $clog2(TileDepth);
  localparam int unsigned TileColumns = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned TileRows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned RowWidth = (TileRows > 1) ? $clog2(TileRows) : 1;
  localparam int unsigned PaddedWidth = TileColumns * TileWidth;

`ifdef ANG_ASAP7_MACROS
  localparam bit UseMacro = (Depth * Width) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
    logic [PaddedWidth-1:0] write_data_padded;
    logic [TileRows-1:0][PaddedWidth-1:0] row_data;
    logic [RowWidth-1:0] row, read_row_q;
    logic [TileAddrWidth-1:0] tile_addr;

    assign write_data_padded = PaddedWidth'(write_data_i);
    if (TileRows > 1) begin : gen_rows
      assign row = RowWidth'(addr_i >> TileAddrWidth);
    end else begin : gen_one_row
      assign row = '0;
    end
    assign tile_addr = TileAddrWidth'(addr_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) read_row_q <= '0;
      else if (enable_i && !write_i) read_row_q <= row;
    end

    for (genvar r = 0; r < TileRows; r++) begin : gen_row
      for (genvar column = 0; column < TileColumns; column++) begin : gen_column
        logic tile_enable;
        assign tile_enable = enable_i && (row == RowWidth'(r));
        if (TileDepth == 64) begin : gen_64
          fakeram7_64x256 u_tile (
            .clk(clk_i),
            .ce_in(tile_enable),
            .we_in(write_i),
            .addr_in(tile_addr),
            .wd_in(write_data_padded[column*TileWidth+:TileWidth]),
            .rd_out(row_data[r][column*TileWidth+:TileWidth])
          );
        end else begin : gen_256
          fakeram7_256x256 u_tile (
            .clk(clk_i),
            .ce_in(tile_enable),
            .we_in(write_i),
            .addr_in(tile_addr),
            .wd_in(write_data_padded[column*TileWidth+:TileWidth]),
            .rd_out(row_data[r][column*TileWidth+:TileWidth])
          );
        end
      end
    end

    if (TileRows > 1) begin : gen_row_select
      assign read_data_o = row_data[read_row_q][Width-1:0];
    end else begin : gen_one_row_select
      assign read_data_o = row_data[0][Width-1:0];
    end
  end else begin : gen_flops
    logic [Width-1:0] storage_q[Depth];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (enable_i && write_i) storage_q[addr_i] <= write_data_i;
      if (enable_i && !write_i) read_data_q <= storage_q[addr_i];
    end

    assign read_data_o = read_data_q;
  end

  `ANG_ASSERT(ram_addr_in_range, enable_i |-> (32'(addr_i) < Depth))
  `ANG_ASSERT_KNOWN(ram_control_known, {enable_i, write_i})

endmodule
