// Top-level testbench buses

interface tb_top_stream_if (
    input logic clk,
    input logic rst_n
);
  logic [511:0] tdata;
  logic [63:0] tkeep;
  logic tlast;
  logic [31:0] tuser;
  logic tvalid;
  logic tready;
endinterface

interface tb_top_axi_if (
    input logic clk,
    input logic rst_n
);
  logic [5:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [511:0] wdata;
  logic [63:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [5:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [5:0] arid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [5:0] rid;
  logic [511:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
endinterface

interface tb_top_lite_if (
    input logic clk,
    input logic rst_n
);
  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
endinterface
