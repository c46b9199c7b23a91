interface ang_tb_ctl_if (
  input logic clk
);
  logic rst_n;
  longint cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface

// both AXI ports, with IDs widened to the testbench width
interface ang_tb_axi_if (
  input logic clk,
  input logic rst_n,
  input longint cycle
);
  logic awvalid;
  logic awready;
  logic [15:0] awid;
  logic [47:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic wvalid;
  logic wready;
  logic [511:0] wdata;
  logic [63:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [15:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [15:0] arid;
  logic [47:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic rvalid;
  logic rready;
  logic [15:0] rid;
  logic [511:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic ruser;
endinterface

interface ang_tb_apb_if (
  input logic clk,
  input logic rst_n,
  input longint cycle
);
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
endinterface
