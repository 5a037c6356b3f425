// Testbench wrapper of kn_top: flat per-port signals for the cocotb bus models

`define KN_TB_REQ_PORT(n)                                                     \
  logic                  s``n``_axi_awvalid;                                  \
  logic                  s``n``_axi_awready;                                  \
  logic [KN_ID_W-1:0]    s``n``_axi_awid;                                     \
  logic [KN_ADDR_W-1:0]  s``n``_axi_awaddr;                                   \
  logic [7:0]            s``n``_axi_awlen;                                    \
  logic [2:0]            s``n``_axi_awsize;                                   \
  logic [1:0]            s``n``_axi_awburst;                                  \
  logic                  s``n``_axi_awlock;                                   \
  logic [3:0]            s``n``_axi_awcache;                                  \
  logic [2:0]            s``n``_axi_awprot;                                   \
  logic [3:0]            s``n``_axi_awqos;                                    \
  logic [3:0]            s``n``_axi_awregion;                                 \
  logic [KN_USER_W-1:0]  s``n``_axi_awuser;                                   \
  logic                  s``n``_axi_wvalid;                                   \
  logic                  s``n``_axi_wready;                                   \
  logic [KN_DATA_W-1:0]  s``n``_axi_wdata;                                    \
  logic [KN_STRB_W-1:0]  s``n``_axi_wstrb;                                    \
  logic                  s``n``_axi_wlast;                                    \
  logic                  s``n``_axi_bvalid;                                   \
  logic                  s``n``_axi_bready;                                   \
  logic [KN_ID_W-1:0]    s``n``_axi_bid;                                      \
  logic [1:0]            s``n``_axi_bresp;                                    \
  logic [KN_BUSER_W-1:0] s``n``_axi_buser;                                    \
  logic                  s``n``_axi_arvalid;                                  \
  logic                  s``n``_axi_arready;                                  \
  logic [KN_ID_W-1:0]    s``n``_axi_arid;                                     \
  logic [KN_ADDR_W-1:0]  s``n``_axi_araddr;                                   \
  logic [7:0]            s``n``_axi_arlen;                                    \
  logic [2:0]            s``n``_axi_arsize;                                   \
  logic [1:0]            s``n``_axi_arburst;                                  \
  logic                  s``n``_axi_arlock;                                   \
  logic [3:0]            s``n``_axi_arcache;                                  \
  logic [2:0]            s``n``_axi_arprot;                                   \
  logic [3:0]            s``n``_axi_arqos;                                    \
  logic [3:0]            s``n``_axi_arregion;                                 \
  logic [KN_USER_W-1:0]  s``n``_axi_aruser;                                   \
  logic                  s``n``_axi_rvalid;                                   \
  logic                  s``n``_axi_rready;                                   \
  logic [KN_ID_W-1:0]    s``n``_axi_rid;                                      \
  logic [KN_DATA_W-1:0]  s``n``_axi_rdata;                                    \
  logic [1:0]            s``n``_axi_rresp;                                    \
  logic                  s``n``_axi_rlast;                                    \
  if (n < NUM_PORTS) begin : g_req_``n                                        \
    assign awvalid[n]          = s``n``_axi_awvalid;                          \
    assign s``n``_axi_awready  = awready[n];                                  \
    assign awid[n]             = s``n``_axi_awid;                             \
    assign awaddr[n]           = s``n``_axi_awaddr;                           \
    assign awlen[n]            = s``n``_axi_awlen;                            \
    assign awsize[n]           = s``n``_axi_awsize;                           \
    assign awburst[n]          = s``n``_axi_awburst;                          \
    assign awlock[n]           = s``n``_axi_awlock;                           \
    assign awcache[n]          = s``n``_axi_awcache;                          \
    assign awprot[n]           = s``n``_axi_awprot;                           \
    assign awqos[n]            = s``n``_axi_awqos;                            \
    assign awregion[n]         = s``n``_axi_awregion;                         \
    assign awuser[n]           = s``n``_axi_awuser;                           \
    assign wvalid[n]           = s``n``_axi_wvalid;                           \
    assign s``n``_axi_wready   = wready[n];                                   \
    assign wdata[n]            = s``n``_axi_wdata;                            \
    assign wstrb[n]            = s``n``_axi_wstrb;                            \
    assign wlast[n]            = s``n``_axi_wlast;                            \
    assign s``n``_axi_bvalid   = bvalid[n];                                   \
    assign bready[n]           = s``n``_axi_bready;                           \
    assign s``n``_axi_bid      = bid[n];                                      \
    assign s``n``_axi_bresp    = bresp[n];                                    \
    assign s``n``_axi_buser    = buser[n];                                    \
    assign arvalid[n]          = s``n``_axi_arvalid;                          \
    assign s``n``_axi_arready  = arready[n];                                  \
    assign arid[n]             = s``n``_axi_arid;                             \
    assign araddr[n]           = s``n``_axi_araddr;                           \
    assign arlen[n]            = s``n``_axi_arlen;                            \
    assign arsize[n]           = s``n``_axi_arsize;                           \
    assign arburst[n]          = s``n``_axi_arburst;                          \
    assign arlock[n]           = s``n``_axi_arlock;                           \
    assign arcache[n]          = s``n``_axi_arcache;                          \
    assign arprot[n]           = s``n``_axi_arprot;                           \
    assign arqos[n]            = s``n``_axi_arqos;                            \
    assign arregion[n]         = s``n``_axi_arregion;                         \
    assign aruser[n]           = s``n``_axi_aruser;                           \
    assign s``n``_axi_rvalid   = rvalid[n];                                   \
    assign rready[n]           = s``n``_axi_rready;                           \
    assign s``n``_axi_rid      = rid[n];                                      \
    assign s``n``_axi_rdata    = rdata[n];                                    \
    assign s``n``_axi_rresp    = rresp[n];                                    \
    assign s``n``_axi_rlast    = rlast[n];                                    \
  end else begin : g_req_unused_``n                                           \
    assign s``n``_axi_awready  = 1'b0;                                        \
    assign s``n``_axi_wready   = 1'b0;                                        \
    assign s``n``_axi_bvalid   = 1'b0;                                        \
    assign s``n``_axi_bid      = '0;                                          \
    assign s``n``_axi_bresp    = '0;                                          \
    assign s``n``_axi_buser    = '0;                                          \
    assign s``n``_axi_arready  = 1'b0;                                        \
    assign s``n``_axi_rvalid   = 1'b0;                                        \
    assign s``n``_axi_rid      = '0;                                          \
    assign s``n``_axi_rdata    = '0;                                          \
    assign s``n``_axi_rresp    = '0;                                          \
    assign s``n``_axi_rlast    = 1'b0;                                        \
  end

`define KN_TB_MEM_PORT(n)                                                     \
  logic                   m``n``_axi_awvalid;                                 \
  logic                   m``n``_axi_awready;                                 \
  logic [KN_MEM_ID_W-1:0] m``n``_axi_awid;                                    \
  logic [KN_ADDR_W-1:0]   m``n``_axi_awaddr;                                  \
  logic [7:0]             m``n``_axi_awlen;                                   \
  logic [2:0]             m``n``_axi_awsize;                                  \
  logic [1:0]             m``n``_axi_awburst;                                 \
  logic [3:0]             m``n``_axi_awcache;                                 \
  logic [2:0]             m``n``_axi_awprot;                                  \
  logic                   m``n``_axi_wvalid;                                  \
  logic                   m``n``_axi_wready;                                  \
  logic [KN_DATA_W-1:0]   m``n``_axi_wdata;                                   \
  logic [KN_STRB_W-1:0]   m``n``_axi_wstrb;                                   \
  logic                   m``n``_axi_wlast;                                   \
  logic                   m``n``_axi_bvalid;                                  \
  logic                   m``n``_axi_bready;                                  \
  logic [KN_MEM_ID_W-1:0] m``n``_axi_bid;                                     \
  logic [1:0]             m``n``_axi_bresp;                                   \
  logic                   m``n``_axi_arvalid;                                 \
  logic                   m``n``_axi_arready;                                 \
  logic [KN_MEM_ID_W-1:0] m``n``_axi_arid;                                    \
  logic [KN_ADDR_W-1:0]   m``n``_axi_araddr;                                  \
  logic [7:0]             m``n``_axi_arlen;                                   \
  logic [2:0]             m``n``_axi_arsize;                                  \
  logic [1:0]             m``n``_axi_arburst;                                 \
  logic [3:0]             m``n``_axi_arcache;                                 \
  logic [2:0]             m``n``_axi_arprot;                                  \
  logic                   m``n``_axi_rvalid;                                  \
  logic                   m``n``_axi_rready;                                  \
  logic [KN_MEM_ID_W-1:0] m``n``_axi_rid;                                     \
  logic [KN_DATA_W-1:0]   m``n``_axi_rdata;                                   \
  logic [1:0]             m``n``_axi_rresp;                                   \
  logic                   m``n``_axi_rlast;                                   \
  if (n < NUM_SLICES) begin : g_mem_``n                                       \
    assign m``n``_axi_awvalid  = m_awvalid[n];                                \
    assign m_awready[n]        = m``n``_axi_awready;                          \
    assign m``n``_axi_awid     = m_awid[n];                                   \
    assign m``n``_axi_awaddr   = m_awaddr[n];                                 \
    assign m``n``_axi_awlen    = m_awlen[n];                                  \
    assign m``n``_axi_awsize   = m_awsize[n];                                 \
    assign m``n``_axi_awburst  = m_awburst[n];                                \
    assign m``n``_axi_awcache  = m_awcache[n];                                \
    assign m``n``_axi_awprot   = m_awprot[n];                                 \
    assign m``n``_axi_wvalid   = m_wvalid[n];                                 \
    assign m_wready[n]         = m``n``_axi_wready;                           \
    assign m``n``_axi_wdata    = m_wdata[n];                                  \
    assign m``n``_axi_wstrb    = m_wstrb[n];                                  \
    assign m``n``_axi_wlast    = m_wlast[n];                                  \
    assign m_bvalid[n]         = m``n``_axi_bvalid;                           \
    assign m``n``_axi_bready   = m_bready[n];                                 \
    assign m_bid[n]            = m``n``_axi_bid;                              \
    assign m_bresp[n]          = m``n``_axi_bresp;                            \
    assign m``n``_axi_arvalid  = m_arvalid[n];                                \
    assign m_arready[n]        = m``n``_axi_arready;                          \
    assign m``n``_axi_arid     = m_arid[n];                                   \
    assign m``n``_axi_araddr   = m_araddr[n];                                 \
    assign m``n``_axi_arlen    = m_arlen[n];                                  \
    assign m``n``_axi_arsize   = m_arsize[n];                                 \
    assign m``n``_axi_arburst  = m_arburst[n];                                \
    assign m``n``_axi_arcache  = m_arcache[n];                                \
    assign m``n``_axi_arprot   = m_arprot[n];                                 \
    assign m_rvalid[n]         = m``n``_axi_rvalid;                           \
    assign m``n``_axi_rready   = m_rready[n];                                 \
    assign m_rid[n]            = m``n``_axi_rid;                              \
    assign m_rdata[n]          = m``n``_axi_rdata;                            \
    assign m_rresp[n]          = m``n``_axi_rresp;                            \
    assign m_rlast[n]          = m``n``_axi_rlast;                            \
  end else begin : g_mem_unused_``n                                           \
    assign m``n``_axi_awvalid  = 1'b0;                                        \
    assign m``n``_axi_awid     = '0;                                          \
    assign m``n``_axi_awaddr   = '0;                                          \
    assign m``n``_axi_awlen    = '0;                                          \
    assign m``n``_axi_awsize   = '0;                                          \
    assign m``n``_axi_awburst  = '0;                                          \
    assign m``n``_axi_awcache  = '0;                                          \
    assign m``n``_axi_awprot   = '0;                                          \
    assign m``n``_axi_wvalid   = 1'b0;                                        \
    assign m``n``_axi_wdata    = '0;                                          \
    assign m``n``_axi_wstrb    = '0;                                          \
    assign m``n``_axi_wlast    = 1'b0;                                        \
    assign m``n``_axi_bready   = 1'b0;                                        \
    assign m``n``_axi_arvalid  = 1'b0;                                        \
    assign m``n``_axi_arid     = '0;                                          \
    assign m``n``_axi_araddr   = '0;                                          \
    assign m``n``_axi_arlen    = '0;                                          \
    assign m``n``_axi_arsize   = '0;                                          \
    assign m``n``_axi_arburst  = '0;                                          \
    assign m``n``_axi_arcache  = '0;                                          \
    assign m``n``_axi_arprot   = '0;                                          \
    assign m``n``_axi_rready   = 1'b0;                                        \
  end

module kn_tb_top
  import kn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 10,
    parameter int unsigned NUM_CORE_PORTS = 8,
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned NUM_SETS = 2048
) (
    input logic clk,
    input logic rst_n
);

  localparam int unsigned MaxPorts = 10;
  localparam int unsigned MaxSlices = 16;

  // Packed request-port buses of kn_top
  logic [NUM_PORTS-1:0]                 awvalid;
  logic [NUM_PORTS-1:0]                 awready;
  logic [NUM_PORTS-1:0][KN_ID_W-1:0]    awid;
  logic [NUM_PORTS-1:0][KN_ADDR_W-1:0]  awaddr;
  logic [NUM_PORTS-1:0][7:0]            awlen;
  logic [NUM_PORTS-1:0][2:0]            awsize;
  logic [NUM_PORTS-1:0][1:0]            awburst;
  logic [NUM_PORTS-1:0]                 awlock;
  logic [NUM_PORTS-1:0][3:0]            awcache;
  logic [NUM_PORTS-1:0][2:0]            awprot;
  logic [NUM_PORTS-1:0][3:0]            awqos;
  logic [NUM_PORTS-1:0][3:0]            awregion;
  logic [NUM_PORTS-1:0][KN_USER_W-1:0]  awuser;
  logic [NUM_PORTS-1:0]                 wvalid;
  logic [NUM_PORTS-1:0]                 wready;
  logic [NUM_PORTS-1:0][KN_DATA_W-1:0]  wdata;
  logic [NUM_PORTS-1:0][KN_STRB_W-1:0]  wstrb;
  logic [NUM_PORTS-1:0]                 wlast;
  logic [NUM_PORTS-1:0]                 bvalid;
  logic [NUM_PORTS-1:0]                 bready;
  logic [NUM_PORTS-1:0][KN_ID_W-1:0]    bid;
  logic [NUM_PORTS-1:0][1:0]            bresp;
  logic [NUM_PORTS-1:0][KN_BUSER_W-1:0] buser;
  logic [NUM_PORTS-1:0]                 arvalid;
  logic [NUM_PORTS-1:0]                 arready;
  logic [NUM_PORTS-1:0][KN_ID_W-1:0]    arid;
  logic [NUM_PORTS-1:0][KN_ADDR_W-1:0]  araddr;
  logic [NUM_PORTS-1:0][7:0]            arlen;
  logic [NUM_PORTS-1:0][2:0]            arsize;
  logic [NUM_PORTS-1:0][1:0]            arburst;
  logic [NUM_PORTS-1:0]                 arlock;
  logic [NUM_PORTS-1:0][3:0]            arcache;
  logic [NUM_PORTS-1:0][2:0]            arprot;
  logic [NUM_PORTS-1:0][3:0]            arqos;
  logic [NUM_PORTS-1:0][3:0]            arregion;
  logic [NUM_PORTS-1:0][KN_USER_W-1:0]  aruser;
  logic [NUM_PORTS-1:0]                 rvalid;
  logic [NUM_PORTS-1:0]                 rready;
  logic [NUM_PORTS-1:0][KN_ID_W-1:0]    rid;
  logic [NUM_PORTS-1:0][KN_DATA_W-1:0]  rdata;
  logic [NUM_PORTS-1:0][1:0]            rresp;
  logic [NUM_PORTS-1:0]                 rlast;

  // Packed memory-port buses of kn_top
  logic [NUM_SLICES-1:0]                  m_awvalid;
  logic [NUM_SLICES-1:0]                  m_awready;
  logic [NUM_SLICES-1:0][KN_MEM_ID_W-1:0] m_awid;
  logic [NUM_SLICES-1:0][KN_ADDR_W-1:0]   m_awaddr;
  logic [NUM_SLICES-1:0][7:0]             m_awlen;
  logic [NUM_SLICES-1:0][2:0]             m_awsize;
  logic [NUM_SLICES-1:0][1:0]             m_awburst;
  logic [NUM_SLICES-1:0][3:0]             m_awcache;
  logic [NUM_SLICES-1:0][2:0]             m_awprot;
  logic [NUM_SLICES-1:0]                  m_wvalid;
  logic [NUM_SLICES-1:0]                  m_wready;
  logic [NUM_SLICES-1:0][KN_DATA_W-1:0]   m_wdata;
  logic [NUM_SLICES-1:0][KN_STRB_W-1:0]   m_wstrb;
  logic [NUM_SLICES-1:0]                  m_wlast;
  logic [NUM_SLICES-1:0]                  m_bvalid;
  logic [NUM_SLICES-1:0]                  m_bready;
  logic [NUM_SLICES-1:0][KN_MEM_ID_W-1:0] m_bid;
  logic [NUM_SLICES-1:0][1:0]             m_bresp;
  logic [NUM_SLICES-1:0]                  m_arvalid;
  logic [NUM_SLICES-1:0]                  m_arready;
  logic [NUM_SLICES-1:0][KN_MEM_ID_W-1:0] m_arid;
  logic [NUM_SLICES-1:0][KN_ADDR_W-1:0]   m_araddr;
  logic [NUM_SLICES-1:0][7:0]             m_arlen;
  logic [NUM_SLICES-1:0][2:0]             m_arsize;
  logic [NUM_SLICES-1:0][1:0]             m_arburst;
  logic [NUM_SLICES-1:0][3:0]             m_arcache;
  logic [NUM_SLICES-1:0][2:0]             m_arprot;
  logic [NUM_SLICES-1:0]                  m_rvalid;
  logic [NUM_SLICES-1:0]                  m_rready;
  logic [NUM_SLICES-1:0][KN_MEM_ID_W-1:0] m_rid;
  logic [NUM_SLICES-1:0][KN_DATA_W-1:0]   m_rdata;
  logic [NUM_SLICES-1:0][1:0]             m_rresp;
  logic [NUM_SLICES-1:0]                  m_rlast;

  // Register port and interrupt
  logic        apb_psel;
  logic        apb_penable;
  logic [15:0] apb_paddr;
  logic        apb_pwrite;
  logic [31:0] apb_pwdata;
  logic [3:0]  apb_pstrb;
  logic [2:0]  apb_pprot;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        irq;

  // Flat request ports s0..s9
  `KN_TB_REQ_PORT(0)
  `KN_TB_REQ_PORT(1)
  `KN_TB_REQ_PORT(2)
  `KN_TB_REQ_PORT(3)
  `KN_TB_REQ_PORT(4)
  `KN_TB_REQ_PORT(5)
  `KN_TB_REQ_PORT(6)
  `KN_TB_REQ_PORT(7)
  `KN_TB_REQ_PORT(8)
  `KN_TB_REQ_PORT(9)

  // Flat memory ports m0..m15
  `KN_TB_MEM_PORT(0)
  `KN_TB_MEM_PORT(1)
  `KN_TB_MEM_PORT(2)
  `KN_TB_MEM_PORT(3)
  `KN_TB_MEM_PORT(4)
  `KN_TB_MEM_PORT(5)
  `KN_TB_MEM_PORT(6)
  `KN_TB_MEM_PORT(7)
  `KN_TB_MEM_PORT(8)
  `KN_TB_MEM_PORT(9)
  `KN_TB_MEM_PORT(10)
  `KN_TB_MEM_PORT(11)
  `KN_TB_MEM_PORT(12)
  `KN_TB_MEM_PORT(13)
  `KN_TB_MEM_PORT(14)
  `KN_TB_MEM_PORT(15)

  // Handshake vectors, so the monitor reads one signal per channel and cycle
  logic [MaxPorts-1:0]  mon_s_aw_fire;
  logic [MaxPorts-1:0]  mon_s_w_fire;
  logic [MaxPorts-1:0]  mon_s_b_fire;
  logic [MaxPorts-1:0]  mon_s_ar_fire;
  logic [MaxPorts-1:0]  mon_s_r_fire;
  logic [MaxSlices-1:0] mon_m_aw_fire;
  logic [MaxSlices-1:0] mon_m_w_fire;
  logic [MaxSlices-1:0] mon_m_b_fire;
  logic [MaxSlices-1:0] mon_m_ar_fire;
  logic [MaxSlices-1:0] mon_m_r_fire;

  always_comb begin
    mon_s_aw_fire = '0;
    mon_s_w_fire  = '0;
    mon_s_b_fire  = '0;
    mon_s_ar_fire = '0;
    mon_s_r_fire  = '0;
    mon_s_aw_fire[NUM_PORTS-1:0] = awvalid & awready;
    mon_s_w_fire[NUM_PORTS-1:0]  = wvalid & wready;
    mon_s_b_fire[NUM_PORTS-1:0]  = bvalid & bready;
    mon_s_ar_fire[NUM_PORTS-1:0] = arvalid & arready;
    mon_s_r_fire[NUM_PORTS-1:0]  = rvalid & rready;
  end

  always_comb begin
    mon_m_aw_fire = '0;
    mon_m_w_fire  = '0;
    mon_m_b_fire  = '0;
    mon_m_ar_fire = '0;
    mon_m_r_fire  = '0;
    mon_m_aw_fire[NUM_SLICES-1:0] = m_awvalid & m_awready;
    mon_m_w_fire[NUM_SLICES-1:0]  = m_wvalid & m_wready;
    mon_m_b_fire[NUM_SLICES-1:0]  = m_bvalid & m_bready;
    mon_m_ar_fire[NUM_SLICES-1:0] = m_arvalid & m_arready;
    mon_m_r_fire[NUM_SLICES-1:0]  = m_rvalid & m_rready;
  end

  kn_top #(
      .NUM_PORTS     (NUM_PORTS),
      .NUM_CORE_PORTS(NUM_CORE_PORTS),
      .NUM_SLICES    (NUM_SLICES),
      .NUM_SETS      (NUM_SETS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axi_awvalid_i (awvalid),
      .s_axi_awready_o (awready),
      .s_axi_awid_i    (awid),
      .s_axi_awaddr_i  (awaddr),
      .s_axi_awlen_i   (awlen),
      .s_axi_awsize_i  (awsize),
      .s_axi_awburst_i (awburst),
      .s_axi_awlock_i  (awlock),
      .s_axi_awcache_i (awcache),
      .s_axi_awprot_i  (awprot),
      .s_axi_awqos_i   (awqos),
      .s_axi_awregion_i(awregion),
      .s_axi_awuser_i  (awuser),
      .s_axi_wvalid_i  (wvalid),
      .s_axi_wready_o  (wready),
      .s_axi_wdata_i   (wdata),
      .s_axi_wstrb_i   (wstrb),
      .s_axi_wlast_i   (wlast),
      .s_axi_bvalid_o  (bvalid),
      .s_axi_bready_i  (bready),
      .s_axi_bid_o     (bid),
      .s_axi_bresp_o   (bresp),
      .s_axi_buser_o   (buser),
      .s_axi_arvalid_i (arvalid),
      .s_axi_arready_o (arready),
      .s_axi_arid_i    (arid),
      .s_axi_araddr_i  (araddr),
      .s_axi_arlen_i   (arlen),
      .s_axi_arsize_i  (arsize),
      .s_axi_arburst_i (arburst),
      .s_axi_arlock_i  (arlock),
      .s_axi_arcache_i (arcache),
      .s_axi_arprot_i  (arprot),
      .s_axi_arqos_i   (arqos),
      .s_axi_arregion_i(arregion),
      .s_axi_aruser_i  (aruser),
      .s_axi_rvalid_o  (rvalid),
      .s_axi_rready_i  (rready),
      .s_axi_rid_o     (rid),
      .s_axi_rdata_o   (rdata),
      .s_axi_rresp_o   (rresp),
      .s_axi_rlast_o   (rlast),
      .m_axi_awvalid_o (m_awvalid),
      .m_axi_awready_i (m_awready),
      .m_axi_awid_o    (m_awid),
      .m_axi_awaddr_o  (m_awaddr),
      .m_axi_awlen_o   (m_awlen),
      .m_axi_awsize_o  (m_awsize),
      .m_axi_awburst_o (m_awburst),
      .m_axi_awcache_o (m_awcache),
      .m_axi_awprot_o  (m_awprot),
      .m_axi_wvalid_o  (m_wvalid),
      .m_axi_wready_i  (m_wready),
      .m_axi_wdata_o   (m_wdata),
      .m_axi_wstrb_o   (m_wstrb),
      .m_axi_wlast_o   (m_wlast),
      .m_axi_bvalid_i  (m_bvalid),
      .m_axi_bready_o  (m_bready),
      .m_axi_bid_i     (m_bid),
      .m_axi_bresp_i   (m_bresp),
      .m_axi_arvalid_o (m_arvalid),
      .m_axi_arready_i (m_arready),
      .m_axi_arid_o    (m_arid),
      .m_axi_araddr_o  (m_araddr),
      .m_axi_arlen_o   (m_arlen),
      .m_axi_arsize_o  (m_arsize),
      .m_axi_arburst_o (m_arburst),
      .m_axi_arcache_o (m_arcache),
      .m_axi_arprot_o  (m_arprot),
      .m_axi_rvalid_i  (m_rvalid),
      .m_axi_rready_o  (m_rready),
      .m_axi_rid_i     (m_rid),
      .m_axi_rdata_i   (m_rdata),
      .m_axi_rresp_i   (m_rresp),
      .m_axi_rlast_i   (m_rlast),
      .apb_psel_i      (apb_psel),
      .apb_penable_i   (apb_penable),
      .apb_paddr_i     (apb_paddr),
      .apb_pwrite_i    (apb_pwrite),
      .apb_pwdata_i    (apb_pwdata),
      .apb_pstrb_i     (apb_pstrb),
      .apb_pprot_i     (apb_pprot),
      .apb_prdata_o    (apb_prdata),
      .apb_pready_o    (apb_pready),
      .apb_pslverr_o   (apb_pslverr),
      .irq_o           (irq)
  );

endmodule

`undef KN_TB_REQ_PORT
`undef KN_TB_MEM_PORT
