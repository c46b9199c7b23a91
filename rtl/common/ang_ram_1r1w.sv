`include "ang_assert.svh"

// one read and one write port, read data registered one cycle after the read.
// a read of the address being written returns the old word. arrays over 4096
// bits map to register-file macros when ANG_ASAP7_MACROS is defined.
module ang_ram_1r1w #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 read_en_i,
  input  logic [AddrWidth-1:0] read_addr_i,
  output logic [Width-1:0]     read_data_o,
  input  logic                 write_en_i,
  input  logic [AddrWidth-1:0] write_addr_i,
  input  logic [Width-1:0]     write_data_i,
  input  logic [Width-1:0]     write_mask_i
);

  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileDepth = (Depth <= 64) ? 64 : 128;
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
    logic [PaddedWidth-1:0] write_data_padded, write_mask_padded;
    logic [TileRows-1:0][PaddedWidth-1:0] row_data;
    logic [RowWidth-1:0] read_row_q;
    logic [RowWidth-1:0] read_row, write_row;
    logic [TileAddrWidth-1:0] read_tile_addr, write_tile_addr;

    assign write_data_padded = PaddedWidth'(write_data_i);
    assign write_mask_padded = PaddedWidth'(write_mask_i);

    if (TileRows > 1) begin : gen_rows
      assign read_row = RowWidth'(read_addr_i >> TileAddrWidth);
      assign write_row = RowWidth'(write_addr_i >> TileAddrWidth);
    end else begin : gen_one_row
      assign read_row = '0;
      assign write_row = '0;
    end
    assign read_tile_addr = TileAddrWidth'(read_addr_i);
    assign write_tile_addr = TileAddrWidth'(write_addr_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) read_row_q <= '0;
      else if (read_en_i) read_row_q <= read_row;
    end

    for (genvar row = 0; row < TileRows; row++) begin : gen_row
      for (genvar column = 0; column < TileColumns; column++) begin : gen_column
        logic read_enable, write_enable;
        assign read_enable = read_en_i && (read_row == RowWidth'(row));
        assign write_enable = write_en_i && (write_row == RowWidth'(row));
        if (TileDepth == 64) begin : gen_64
          fakeregfile_64x64 u_tile (
            .rclk(clk_i),
            .wclk(clk_i),
            .ren_in(read_enable),
            .raddr_in(read_tile_addr),
            .rdata_out(row_data[row][column*TileWidth+:TileWidth]),
            .wen_in(write_enable),
            .waddr_in(write_tile_addr),
            .wdata_in(write_data_padded[column*TileWidth+:TileWidth]),
            .wmask_in(write_mask_padded[column*TileWidth+:TileWidth])
          );
        end else begin : gen_128
          fakeregfile_128x64 u_tile (
            .rclk(clk_i),
            .wclk(clk_i),
            .ren_in(read_enable),
            .raddr_in(read_tile_addr),
            .rdata_out(row_data[row][column*TileWidth+:TileWidth]),
            .wen_in(write_enable),
            .waddr_in(write_tile_addr),
            .wdata_in(write_data_padded[column*TileWidth+:TileWidth]),
            .wmask_in(write_mask_padded[column*TileWidth+:TileWidth])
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
      if (write_en_i) begin
        storage_q[write_addr_i] <= (storage_q[write_addr_i] & ~write_mask_i)
                                   | (write_data_i & write_mask_i);
      end
      if (read_en_i) read_data_q <= storage_q[read_addr_i];
    end

    assign read_data_o = read_data_q;
  end

  `ANG_ASSERT(ram_read_in_range, read_en_i |-> (32'(read_addr_i) < Depth))
  `ANG_ASSERT(ram_write_in_range, write_en_i |-> (32'(write_addr_i) < Depth))
  `ANG_ASSERT_KNOWN(ram_enables_known, {read_en_i, write_en_i})

endmodule
