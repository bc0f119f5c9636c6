// Register file on the AXI4-Lite port

module mcx_regs
  import mcx_pkg::*;
#(
    localparam int unsigned RingIndexWidth = 17
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [LITE_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [LITE_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [LITE_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [LITE_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // Settings and doorbells
    output global_cfg_t                      cfg,
    output logic                             cmd_doorbell,
    output logic        [RingIndexWidth-1:0] cmd_prod,
    output logic        [RingIndexWidth-1:0] cpl_cons,
    output logic        [RingIndexWidth-1:0] evt_cons,

    // Engine state
    input logic                                                  status_idle,
    input logic                                                  status_cmd_busy,
    input logic                                                  status_ready,
    input logic                                                  mem_error_set,
    input logic [ RingIndexWidth-1:0]                            cmd_cons,
    input logic [ RingIndexWidth-1:0]                            cpl_prod,
    input logic [ RingIndexWidth-1:0]                            evt_prod,
    input logic [               31:0]                            events_lost,
    input logic [           DIRS-1:0][INGRESS_REASONS-1:0][63:0] ingress_count,
    input logic [ACCESS_COUNTERS-1:0][               31:0]       access_count
);

  localparam int unsigned WordWidth = LITE_ADDR_W - 2;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlaveError = 2'b10;

  typedef logic [WordWidth-1:0] word_t;

  function automatic word_t word_of(input logic [LITE_ADDR_W-1:0] address);
    return word_t'(address >> 2);
  endfunction

  logic aw_held;
  logic w_held;
  logic ar_held;
  word_t write_word;
  word_t read_word;
  logic [LITE_DATA_W-1:0] write_data;
  logic write_strobes_full;
  logic write_go;
  logic write_ok;
  logic read_go;
  logic [LITE_DATA_W-1:0] read_value;
  logic [LITE_DATA_W-1:0] high_capture;
  logic high_load;
  logic [LITE_DATA_W-1:0] high_value;
  logic mem_error;
  logic [1:0] control;

  // Write address and data are taken in either order
  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready = rst_n && !w_held;
  assign write_go = aw_held && w_held && !s_axil_bvalid;
  assign write_ok = write_go && write_strobes_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      s_axil_bvalid <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end
      if (write_go) begin
        aw_held <= 1'b0;
        w_held <= 1'b0;
        s_axil_bvalid <= 1'b1;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_word <= word_of(s_axil_awaddr);
    end
    if (s_axil_wvalid && s_axil_wready) begin
      write_data <= s_axil_wdata;
      write_strobes_full <= s_axil_wstrb == 4'hf;
    end
    if (write_go) begin
      s_axil_bresp <= write_strobes_full ? RespOkay : RespSlaveError;
    end
  end

  // Read waits while a complete write is held, so a write presented with it is served first
  assign s_axil_arready = rst_n && !ar_held && !s_axil_rvalid;
  assign read_go = ar_held && !(aw_held && w_held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
      s_axil_rvalid <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end
      if (read_go) begin
        ar_held <= 1'b0;
        s_axil_rvalid <= 1'b1;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      read_word <= word_of(s_axil_araddr);
    end
    if (read_go) begin
      s_axil_rdata <= read_value;
      s_axil_rresp <= RespOkay;
    end
  end

  // Writable registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      control <= '0;
      mem_error <= 1'b0;
      cfg.cmd_base <= '0;
      cfg.cmd_size_log2 <= '0;
      cmd_prod <= '0;
      cfg.cpl_base <= '0;
      cfg.cpl_size_log2 <= '0;
      cpl_cons <= '0;
      cfg.evt_base <= '0;
      cfg.evt_size_log2 <= '0;
      evt_cons <= '0;
      cfg.ctx_base <= '0;
      cfg.ctx_epoch <= '0;
      cfg.msi_addr <= '0;
      cfg.msi_data <= '0;
      cfg.evt_coal_count <= 16'(EVT_COAL_COUNT_RESET);
      cfg.evt_coal_timer <= 24'(EVT_COAL_TIMER_RESET);
      cfg.inflight_out <= 24'(INFLIGHT_RESET);
      cfg.inflight_in <= 24'(INFLIGHT_RESET);
      cfg.drr_quantum <= 16'(DRR_QUANTUM_RESET);
      cfg.cold_time <= 24'(COLD_TIME_RESET);
      cfg.seq_lease <= SEQ_LEASE_RESET;
      cfg.set_way_limit <= (CACHE_WAY_W + 1)'(SET_WAY_LIMIT_RESET);
      cfg.reserve_out <= PAGE_COUNT_W'(RESERVE_RESET);
      cfg.reserve_in <= PAGE_COUNT_W'(RESERVE_RESET);
      cmd_doorbell <= 1'b0;
    end else begin
      cmd_doorbell <= 1'b0;
      if (mem_error_set) begin
        mem_error <= 1'b1;
      end
      if (write_ok) begin
        case ({
          write_word, 2'b00
        })
          REG_CONTROL: control <= write_data[1:0];
          REG_STATUS: begin
            if (write_data[STATUS_BIT_MEM_ERROR] && !mem_error_set) begin
              mem_error <= 1'b0;
            end
          end
          REG_CMD_BASE_LO: cfg.cmd_base[31:0] <= {write_data[31:7], 7'd0};
          REG_CMD_BASE_HI: cfg.cmd_base[63:32] <= write_data;
          REG_CMD_SIZE: cfg.cmd_size_log2 <= write_data[4:0];
          REG_CMD_PROD: begin
            cmd_prod <= write_data[RingIndexWidth-1:0];
            cmd_doorbell <= 1'b1;
          end
          REG_CPL_BASE_LO: cfg.cpl_base[31:0] <= {write_data[31:7], 7'd0};
          REG_CPL_BASE_HI: cfg.cpl_base[63:32] <= write_data;
          REG_CPL_SIZE: cfg.cpl_size_log2 <= write_data[4:0];
          REG_CPL_CONS: cpl_cons <= write_data[RingIndexWidth-1:0];
          REG_EVT_BASE_LO: cfg.evt_base[31:0] <= {write_data[31:6], 6'd0};
          REG_EVT_BASE_HI: cfg.evt_base[63:32] <= write_data;
          REG_EVT_SIZE: cfg.evt_size_log2 <= write_data[4:0];
          REG_EVT_CONS: evt_cons <= write_data[RingIndexWidth-1:0];
          REG_CTX_BASE_LO: cfg.ctx_base[31:0] <= {write_data[31:10], 10'd0};
          REG_CTX_BASE_HI: cfg.ctx_base[63:32] <= write_data;
          REG_CTX_EPOCH: cfg.ctx_epoch <= write_data;
          REG_MSI_ADDR_LO: cfg.msi_addr[31:0] <= {write_data[31:2], 2'd0};
          REG_MSI_ADDR_HI: cfg.msi_addr[63:32] <= write_data;
          REG_MSI_DATA: cfg.msi_data <= write_data;
          REG_EVT_COAL_COUNT: cfg.evt_coal_count <= write_data[15:0];
          REG_EVT_COAL_TIMER: cfg.evt_coal_timer <= write_data[23:0];
          REG_INFLIGHT_OUT: cfg.inflight_out <= write_data[23:0];
          REG_INFLIGHT_IN: cfg.inflight_in <= write_data[23:0];
          REG_DRR_QUANTUM: cfg.drr_quantum <= write_data[15:0];
          REG_COLD_TIME: cfg.cold_time <= write_data[23:0];
          REG_SEQ_LEASE: cfg.seq_lease <= write_data;
          REG_SET_WAY_LIMIT: cfg.set_way_limit <= write_data[CACHE_WAY_W:0];
          REG_RESERVE_OUT: cfg.reserve_out <= write_data[PAGE_COUNT_W-1:0];
          REG_RESERVE_IN: cfg.reserve_in <= write_data[PAGE_COUNT_W-1:0];
          default: ;
        endcase
      end
    end
  end

  assign cfg.enable = control[CONTROL_ENABLE];
  assign cfg.msi_enable = control[CONTROL_MSI_ENABLE];

  // Counter words: low word reads capture the high word for the following high read
  always_comb begin
    high_load  = 1'b0;
    high_value = '0;
    for (int d = 0; d < DIRS; d++) begin
      for (int r = 0; r < INGRESS_REASONS; r++) begin
        if (read_word == word_of(REG_INGRESS_COUNT_OUT + LITE_ADDR_W'(64 * d + 8 * r))) begin
          high_load  = 1'b1;
          high_value = ingress_count[d][r][63:32];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_capture <= '0;
    end else if (read_go && high_load) begin
      high_capture <= high_value;
    end
  end

  // Read data
  always_comb begin
    read_value = '0;
    case ({
      read_word, 2'b00
    })
      REG_ID: read_value = ID_VALUE;
      REG_CONTROL: read_value = 32'(control);
      REG_STATUS: begin
        read_value[STATUS_BIT_IDLE] = status_idle;
        read_value[STATUS_BIT_CMD_BUSY] = status_cmd_busy;
        read_value[STATUS_BIT_MEM_ERROR] = mem_error;
        read_value[STATUS_BIT_READY] = status_ready;
      end
      REG_CMD_BASE_LO: read_value = cfg.cmd_base[31:0];
      REG_CMD_BASE_HI: read_value = cfg.cmd_base[63:32];
      REG_CMD_SIZE: read_value = 32'(cfg.cmd_size_log2);
      REG_CMD_PROD: read_value = 32'(cmd_prod);
      REG_CMD_CONS: read_value = 32'(cmd_cons);
      REG_CPL_BASE_LO: read_value = cfg.cpl_base[31:0];
      REG_CPL_BASE_HI: read_value = cfg.cpl_base[63:32];
      REG_CPL_SIZE: read_value = 32'(cfg.cpl_size_log2);
      REG_CPL_PROD: read_value = 32'(cpl_prod);
      REG_CPL_CONS: read_value = 32'(cpl_cons);
      REG_EVT_BASE_LO: read_value = cfg.evt_base[31:0];
      REG_EVT_BASE_HI: read_value = cfg.evt_base[63:32];
      REG_EVT_SIZE: read_value = 32'(cfg.evt_size_log2);
      REG_EVT_PROD: read_value = 32'(evt_prod);
      REG_EVT_CONS: read_value = 32'(evt_cons);
      REG_CTX_BASE_LO: read_value = cfg.ctx_base[31:0];
      REG_CTX_BASE_HI: read_value = cfg.ctx_base[63:32];
      REG_CTX_EPOCH: read_value = cfg.ctx_epoch;
      REG_MSI_ADDR_LO: read_value = cfg.msi_addr[31:0];
      REG_MSI_ADDR_HI: read_value = cfg.msi_addr[63:32];
      REG_MSI_DATA: read_value = cfg.msi_data;
      REG_EVT_COAL_COUNT: read_value = 32'(cfg.evt_coal_count);
      REG_EVT_COAL_TIMER: read_value = 32'(cfg.evt_coal_timer);
      REG_INFLIGHT_OUT: read_value = 32'(cfg.inflight_out);
      REG_INFLIGHT_IN: read_value = 32'(cfg.inflight_in);
      REG_DRR_QUANTUM: read_value = 32'(cfg.drr_quantum);
      REG_COLD_TIME: read_value = 32'(cfg.cold_time);
      REG_SEQ_LEASE: read_value = cfg.seq_lease;
      REG_SET_WAY_LIMIT: read_value = 32'(cfg.set_way_limit);
      REG_RESERVE_OUT: read_value = 32'(cfg.reserve_out);
      REG_RESERVE_IN: read_value = 32'(cfg.reserve_in);
      REG_EVENTS_LOST: read_value = events_lost;
      default: begin
        for (int d = 0; d < DIRS; d++) begin
          for (int r = 0; r < INGRESS_REASONS; r++) begin
            if (read_word == word_of(REG_INGRESS_COUNT_OUT + LITE_ADDR_W'(64 * d + 8 * r))) begin
              read_value = ingress_count[d][r][31:0];
            end
            if (read_word == word_of(
                    REG_INGRESS_COUNT_OUT + LITE_ADDR_W'(64 * d + 8 * r + 4)
                )) begin
              read_value = high_capture;
            end
          end
        end
        for (int a = 0; a < ACCESS_COUNTERS; a++) begin
          if (read_word == word_of(REG_ACCESS_COUNT + LITE_ADDR_W'(4 * a))) begin
            read_value = access_count[a];
          end
        end
      end
    endcase
  end

endmodule
