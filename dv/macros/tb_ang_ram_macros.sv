`include "ang_assert.svh"

// the ram wrappers built over the macro models, against plain arrays held
// here. run with ANG_ASAP7_MACROS defined, or the flop variants are tested.
module tb_ang_ram_macros;

  localparam int unsigned Cycles = 20000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned errors = 0;

  always #5 clk_i = ~clk_i;

  // one read one write, two shapes: one tile row of 64-bit columns, and two
  // 128-deep rows with a padded last column
  localparam int unsigned WideDepth = 64;
  localparam int unsigned WideWidth = 512;
  localparam int unsigned DeepDepth = 256;
  localparam int unsigned DeepWidth = 96;

  logic wide_read_en, wide_write_en;
  logic [$clog2(WideDepth)-1:0] wide_read_addr, wide_write_addr;
  logic [WideWidth-1:0] wide_write_data, wide_write_mask, wide_read_data;
  logic [WideWidth-1:0] wide_model[WideDepth];
  logic [WideWidth-1:0] wide_expected;
  logic wide_check;

  ang_ram_1r1w #(
    .Depth(WideDepth),
    .Width(WideWidth)
  ) u_wide (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .read_en_i(wide_read_en),
    .read_addr_i(wide_read_addr),
    .read_data_o(wide_read_data),
    .write_en_i(wide_write_en),
    .write_addr_i(wide_write_addr),
    .write_data_i(wide_write_data),
    .write_mask_i(wide_write_mask)
  );

  logic deep_read_en, deep_write_en;
  logic [$clog2(DeepDepth)-1:0] deep_read_addr, deep_write_addr;
  logic [DeepWidth-1:0] deep_write_data, deep_write_mask, deep_read_data;
  logic [DeepWidth-1:0] deep_model[DeepDepth];
  logic [DeepWidth-1:0] deep_expected;
  logic deep_check;

  ang_ram_1r1w #(
    .Depth(DeepDepth),
    .Width(DeepWidth)
  ) u_deep (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .read_en_i(deep_read_en),
    .read_addr_i(deep_read_addr),
    .read_data_o(deep_read_data),
    .write_en_i(deep_write_en),
    .write_addr_i(deep_write_addr),
    .write_data_i(deep_write_data),
    .write_mask_i(deep_write_mask)
  );

  // single port, 256-deep rows of two columns
  localparam int unsigned PortDepth = 512;
  localparam int unsigned PortWidth = 512;

  logic port_enable, port_write;
  logic [$clog2(PortDepth)-1:0] port_addr;
  logic [PortWidth-1:0] port_write_data, port_read_data;
  logic [PortWidth-1:0] port_model[PortDepth];
  logic [PortWidth-1:0] port_expected;
  logic port_check;

  ang_ram_1rw #(
    .Depth(PortDepth),
    .Width(PortWidth)
  ) u_port (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .enable_i(port_enable),
    .write_i(port_write),
    .addr_i(port_addr),
    .write_data_i(port_write_data),
    .read_data_o(port_read_data)
  );

  function automatic logic [WideWidth-1:0] random_bits();
    logic [WideWidth-1:0] bits;
    for (int word = 0; word < WideWidth / 32; word++) bits[word*32+:32] = $urandom();
    return bits;
  endfunction

  // stimulus: a write to the address being read is common, to catch a read
  // that sees the new word
  task automatic drive();
    wide_read_en = ($urandom_range(3) != 0);
    wide_write_en = ($urandom_range(1) != 0);
    wide_read_addr = $bits(wide_read_addr)'($urandom_range(WideDepth - 1));
    wide_write_addr = ($urandom_range(3) == 0) ? wide_read_addr
                                               : $bits(wide_write_addr)'($urandom_range(WideDepth - 1));
    wide_write_data = random_bits();
    wide_write_mask = ($urandom_range(1) != 0) ? '1 : random_bits();

    deep_read_en = ($urandom_range(3) != 0);
    deep_write_en = ($urandom_range(1) != 0);
    deep_read_addr = $bits(deep_read_addr)'($urandom_range(DeepDepth - 1));
    deep_write_addr = ($urandom_range(3) == 0) ? deep_read_addr
                                               : $bits(deep_write_addr)'($urandom_range(DeepDepth - 1));
    deep_write_data = DeepWidth'(random_bits());
    deep_write_mask = ($urandom_range(1) != 0) ? '1 : DeepWidth'(random_bits());

    port_enable = ($urandom_range(3) != 0);
    port_write = ($urandom_range(1) != 0);
    port_addr = $bits(port_addr)'($urandom_range(PortDepth - 1));
    port_write_data = random_bits();
  endtask

  // reference arrays and expected read data
  always_ff @(posedge clk_i) begin
    wide_check <= 1'b0;
    deep_check <= 1'b0;
    port_check <= 1'b0;
    if (rst_ni) begin
      if (wide_read_en) begin
        wide_expected <= wide_model[wide_read_addr];
        wide_check <= 1'b1;
      end
      if (wide_write_en) begin
        wide_model[wide_write_addr] <= (wide_model[wide_write_addr] & ~wide_write_mask)
                                       | (wide_write_data & wide_write_mask);
      end

      if (deep_read_en) begin
        deep_expected <= deep_model[deep_read_addr];
        deep_check <= 1'b1;
      end
      if (deep_write_en) begin
        deep_model[deep_write_addr] <= (deep_model[deep_write_addr] & ~deep_write_mask)
                                       | (deep_write_data & deep_write_mask);
      end

      if (port_enable && port_write) port_model[port_addr] <= port_write_data;
      if (port_enable && !port_write) begin
        port_expected <= port_model[port_addr];
        port_check <= 1'b1;
      end
    end
  end

  // read data holds until the next read, so it is compared on every cycle
  logic wide_seen, deep_seen, port_seen;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wide_seen <= 1'b0;
      deep_seen <= 1'b0;
      port_seen <= 1'b0;
    end else begin
      wide_seen <= wide_seen || wide_check;
      deep_seen <= deep_seen || deep_check;
      port_seen <= port_seen || port_check;
      if ((wide_check || wide_seen) && wide_read_data !== wide_expected) begin
        errors <= errors + 1;
        $error("wide read data %h, expected %h", wide_read_data, wide_expected);
      end
      if ((deep_check || deep_seen) && deep_read_data !== deep_expected) begin
        errors <= errors + 1;
        $error("deep read data %h, expected %h", deep_read_data, deep_expected);
      end
      if ((port_check || port_seen) && port_read_data !== port_expected) begin
        errors <= errors + 1;
        $error("port read data %h, expected %h", port_read_data, port_expected);
      end
    end
  end

  // every word is written once before the random phase, so reads are known
  initial begin
    wide_read_en = 1'b0;
    wide_write_en = 1'b0;
    deep_read_en = 1'b0;
    deep_write_en = 1'b0;
    port_enable = 1'b0;
    port_write = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_ni = 1'b1;

    for (int address = 0; address < PortDepth; address++) begin
      @(negedge clk_i);
      wide_write_en = (address < WideDepth);
      wide_write_addr = address[$clog2(WideDepth)-1:0];
      wide_write_data = random_bits();
      wide_write_mask = '1;
      deep_write_en = (address < DeepDepth);
      deep_write_addr = address[$clog2(DeepDepth)-1:0];
      deep_write_data = DeepWidth'(random_bits());
      deep_write_mask = '1;
      port_enable = 1'b1;
      port_write = 1'b1;
      port_addr = address[$clog2(PortDepth)-1:0];
      port_write_data = random_bits();
    end

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      drive();
    end

    @(negedge clk_i);
    wide_read_en = 1'b0;
    wide_write_en = 1'b0;
    deep_read_en = 1'b0;
    deep_write_en = 1'b0;
    port_enable = 1'b0;
    repeat (3) @(posedge clk_i);

    if (errors == 0 && wide_seen && deep_seen && port_seen) $display("TEST PASSED ram-macros");
    else $error("TEST FAILED ram-macros with %0d errors", errors);
    $finish;
  end

endmodule
