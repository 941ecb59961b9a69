// APB register file

module plk_reg (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    reg_dc_bypass,
    reg_dc_shift,
    reg_ch_enable,
    reg_ch_disable,
    reg_acq_pre_thresh,
    reg_acq_det_thresh,
    reg_acq_conf_thresh,
    reg_coef_wr_valid,
    reg_coef_wr_addr,
    reg_coef_wr_data,
    reg_swap_req,
    chz_swap_pending,
    chz_swap_cnt,
    chz_frame_tick,
    chz_frame_newest,
    ctx_snap_req,
    ctx_snap_ch,
    ctx_snap_frame,
    reg_snap_cfg,
    reg_snap_epoch,
    in_ovr_evt,
    acq_conf_evt,
    acq_dup_evt,
    ctx_drop_evt,
    ctx_ring_trunc_evt,
    ctx_abort_evt,
    ctx_active_cnt,
    out_rec_evt
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  `include "plk_params.vh"
  `include "plk_defs.vh"
  `include "plk_regs.vh"

  // Write targets, one-hot
  localparam WR_CTRL = 0;
  localparam WR_IRQ_STATUS = 1;
  localparam WR_IRQ_ENABLE = 2;
  localparam WR_SWAP = 3;
  localparam WR_CH_ENABLE = 4;
  localparam WR_COMMIT = 5;
  localparam WR_PRE_THRESH = 6;
  localparam WR_DET_THRESH = 7;
  localparam WR_CONF_THRESH = 8;
  localparam WR_SHADOW_CFG = 9;
  localparam WR_SHADOW_SYNC = 10;
  localparam WR_COEF = 11;
  localparam WR_KINDS = 12;

  // Per-channel register offsets as word indices
  localparam [2:0] CH_SHADOW_CFG = 3'd0;
  localparam [2:0] CH_SHADOW_SYNC = 3'd1;
  localparam [2:0] CH_CUR_CFG = 3'd2;
  localparam [2:0] CH_CUR_SYNC = 3'd3;
  localparam [2:0] CH_CUR_STATE = 3'd4;
  localparam [2:0] CH_CUR_FRAME = 3'd5;
  localparam [2:0] CH_PREV_CFG = 3'd6;
  localparam [2:0] CH_PREV_SYNC = 3'd7;

  localparam LOG_PAYLOAD = $clog2(MAX_PAYLOAD);
  localparam LOG_SPACING = $clog2(MAX_PILOT_SPACING);
  localparam LOG_ACQ = $clog2(ACQ_N);
  localparam [31:0] BUILD_VALUE = (LOG_PAYLOAD << 24) | (LOG_SPACING << 20) | (LOG_ACQ << 16) |
      (NUM_CTX << 8) | NUM_CH;
  localparam [31:0] HOLD_LIMIT = HOLD_FRAMES;
  localparam [31:0] PS_MIN = 32;
  localparam [31:0] PS_MAX = MAX_PILOT_SPACING;
  localparam [31:0] PAY_MAX = MAX_PAYLOAD;
  localparam [31:0] COEF_LIMIT = COEF_NUM;
  localparam [31:0] CH_LIMIT = NUM_CH;
  localparam [31:0] CFG_USED_MASK = (((1 << CFG_RATE_W) - 1) << CFG_RATE_LSB) |
      (1 << CFG_ROLLOFF_BIT) | (1 << CFG_PLEN_BIT) | (1 << CFG_INTERP_BIT) |
      (((1 << CFG_PS_W) - 1) << CFG_PS_LSB) | (((1 << CFG_PAY_W) - 1) << CFG_PAY_LSB);

  input clk;
  input rst_n;

  input [APB_AW-1:0] paddr;
  input psel;
  input penable;
  input pwrite;
  input [31:0] pwdata;
  input [3:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes carry no meaning for this slave
  input [2:0] pprot;
  // Frame age is compared every cycle, so the tick itself is not needed
  input chz_frame_tick;
  /* verilator lint_on UNUSEDSIGNAL */
  output [31:0] prdata;
  output pready;
  output pslverr;
  output irq;

  output reg_dc_bypass;
  output [DC_SHIFT_W-1:0] reg_dc_shift;
  output [NUM_CH-1:0] reg_ch_enable;
  output [NUM_CH-1:0] reg_ch_disable;
  output [THR_W-1:0] reg_acq_pre_thresh;
  output [THR_W-1:0] reg_acq_det_thresh;
  output [THR_W-1:0] reg_acq_conf_thresh;
  output reg_coef_wr_valid;
  output [COEF_ADDR_W-1:0] reg_coef_wr_addr;
  output [COEF_W-1:0] reg_coef_wr_data;
  output reg_swap_req;

  input chz_swap_pending;
  input [SWAPC_W-1:0] chz_swap_cnt;
  input [FRAME_W-1:0] chz_frame_newest;

  input ctx_snap_req;
  /* verilator lint_off UNUSEDSIGNAL */
  // Channel fields are sized for the largest build
  input [CHN_W-1:0] ctx_snap_ch;
  /* verilator lint_on UNUSEDSIGNAL */
  input [FRAME_W-1:0] ctx_snap_frame;
  output [CFG_W-1:0] reg_snap_cfg;
  output [EPOCH_W-1:0] reg_snap_epoch;

  input in_ovr_evt;
  input acq_conf_evt;
  input acq_dup_evt;
  input ctx_drop_evt;
  input ctx_ring_trunc_evt;
  input ctx_abort_evt;
  input [ID_W:0] ctx_active_cnt;
  input out_rec_evt;

  // Bus state
  reg reg_pready_q;
  reg reg_armed_q;
  reg [31:0] reg_prdata_q;
  reg reg_pslverr_q;
  reg [WR_KINDS-1:0] reg_wr_kind_q;
  reg [CH_W-1:0] reg_wr_ch_q;
  reg [31:0] reg_wdata_q;
  reg [COEF_ADDR_W-1:0] reg_wr_coef_q;

  // Global registers
  reg reg_enable_q;
  reg reg_dc_bypass_q;
  reg [DC_SHIFT_W-1:0] reg_dc_shift_q;
  reg [NUM_CH-1:0] reg_ch_en_q;
  reg [NUM_CH-1:0] reg_eff_en_q;
  reg [NUM_CH-1:0] reg_ch_disable_q;
  reg [THR_W-1:0] reg_pre_thresh_q;
  reg [THR_W-1:0] reg_det_thresh_q;
  reg [THR_W-1:0] reg_conf_thresh_q;
  reg reg_coef_valid_q;
  reg [COEF_ADDR_W-1:0] reg_coef_addr_q;
  reg [COEF_W-1:0] reg_coef_data_q;
  reg reg_swap_req_q;
  reg reg_swap_busy_d_q;
  reg [IRQ_W-1:0] reg_irq_status_q;
  reg [IRQ_W-1:0] reg_irq_enable_q;
  reg reg_irq_q;

  // Event counters
  reg [CNT_W-1:0] reg_cnt_confirm_q;
  reg [CNT_W-1:0] reg_cnt_drop_q;
  reg [CNT_W-1:0] reg_cnt_dup_q;
  reg [CNT_W-1:0] reg_cnt_trunc_q;
  reg [CNT_W-1:0] reg_cnt_record_q;
  reg [CNT_W-1:0] reg_cnt_overrun_q;
  reg [CNT_W-1:0] reg_cnt_commit_q;
  reg [CNT_W-1:0] reg_cnt_abort_q;

  // Per-channel banks, channel c in bits [32c +: 32]
  wire [32*NUM_CH-1:0] reg_shadow_cfg;
  wire [32*NUM_CH-1:0] reg_shadow_sync;
  wire [32*NUM_CH-1:0] reg_cur_cfg;
  wire [32*NUM_CH-1:0] reg_cur_sync;
  wire [32*NUM_CH-1:0] reg_prev_cfg;
  wire [32*NUM_CH-1:0] reg_prev_sync;
  wire [EPOCH_W*NUM_CH-1:0] reg_cur_epoch;
  wire [EPOCH_W*NUM_CH-1:0] reg_prev_epoch;
  wire [FRAME_W*NUM_CH-1:0] reg_commit_frame;
  wire [NUM_CH-1:0] reg_held;

  // Snapshot output
  reg [CFG_W-1:0] reg_snap_cfg_q;
  reg [EPOCH_W-1:0] reg_snap_epoch_q;

  // Decode and write strobes
  reg [31:0] reg_rd_value;
  reg reg_dec_err;
  reg [WR_KINDS-1:0] reg_dec_kind;
  wire reg_capture;
  wire reg_access_done;
  wire [WR_KINDS-1:0] reg_fire;
  wire reg_addr_global;
  wire reg_addr_chan;
  wire reg_addr_coef;
  wire [4:0] reg_addr_ch_full;
  wire [CH_W-1:0] reg_addr_ch;
  wire [2:0] reg_addr_word;
  wire [9:0] reg_addr_coef_idx;
  wire reg_chan_mapped;
  wire reg_coef_mapped;
  wire [CFG_PS_W-1:0] reg_cfg_ps;
  wire [CFG_PAY_W-1:0] reg_cfg_pay;
  wire reg_cfg_bad;
  wire reg_swap_busy;
  wire reg_swap_done;
  wire [NUM_CH-1:0] reg_commit_set;
  wire reg_commit_fire;
  wire [FRAME_W-1:0] reg_commit_stamp;
  wire [FRAME_W-1:0] reg_release_frame;
  wire reg_enable_next;
  wire [NUM_CH-1:0] reg_ch_en_next;
  wire [NUM_CH-1:0] reg_eff_en_next;
  wire [IRQ_W-1:0] reg_irq_events;
  wire [IRQ_W-1:0] reg_irq_clear;
  wire [IRQ_W-1:0] reg_irq_status_next;
  wire [IRQ_W-1:0] reg_irq_enable_next;
  wire [CH_W-1:0] reg_snap_idx;
  wire [FRAME_W-1:0] reg_snap_cf;
  wire [FRAME_W-1:0] reg_snap_age;
  wire reg_snap_use_cur;

  // Decode the transfer once per setup phase
  assign reg_capture = psel & (~penable | ~reg_pready_q);
  assign reg_access_done = psel & penable & reg_pready_q & reg_armed_q;
  assign reg_fire = reg_access_done ? reg_wr_kind_q : {WR_KINDS{1'b0}};

  // Split the address space into regions
  assign reg_addr_global = (paddr[15:10] == 6'd0);
  assign reg_addr_chan = (paddr[15:10] == 6'd1);
  assign reg_addr_coef = (paddr[15:12] == 4'd1);
  assign reg_addr_ch_full = paddr[9:5];
  assign reg_addr_ch = paddr[5+:CH_W];
  assign reg_addr_word = paddr[4:2];
  assign reg_addr_coef_idx = paddr[11:2];
  assign reg_chan_mapped = ({27'd0, reg_addr_ch_full} < CH_LIMIT);
  assign reg_coef_mapped = ({22'd0, reg_addr_coef_idx} < COEF_LIMIT);

  // Check a burst format value against its legal ranges
  assign reg_cfg_ps = pwdata[CFG_PS_LSB+:CFG_PS_W];
  assign reg_cfg_pay = pwdata[CFG_PAY_LSB+:CFG_PAY_W];
  assign reg_cfg_bad = ((pwdata & ~CFG_USED_MASK) != 32'd0) ||
      ({22'd0, reg_cfg_ps} < PS_MIN) || ({22'd0, reg_cfg_ps} > PS_MAX) ||
      (reg_cfg_pay == 12'd0) || ({20'd0, reg_cfg_pay} > PAY_MAX);

  assign reg_swap_busy = reg_swap_req_q | chz_swap_pending;

  always @(*) begin
    reg_rd_value = 32'd0;
    reg_dec_err  = 1'b0;
    reg_dec_kind = {WR_KINDS{1'b0}};

    // Look up the register and its write target
    if (reg_addr_global) begin
      case ({
        6'd0, paddr[9:2], 2'b00
      })
        REG_ID: begin
          reg_rd_value = ID_VALUE;
          reg_dec_err  = pwrite;
        end
        REG_BUILD: begin
          reg_rd_value = BUILD_VALUE;
          reg_dec_err  = pwrite;
        end
        REG_CTRL: begin
          reg_rd_value[CTRL_ENABLE_BIT] = reg_enable_q;
          reg_rd_value[CTRL_DC_BYPASS_BIT] = reg_dc_bypass_q;
          reg_rd_value[CTRL_DC_SHIFT_LSB+:DC_SHIFT_W] = reg_dc_shift_q;
          reg_dec_err = pwrite & (pwdata[CTRL_DC_SHIFT_LSB+:DC_SHIFT_W] < DC_SHIFT_MIN);
          reg_dec_kind[WR_CTRL] = 1'b1;
        end
        REG_STATUS: begin
          reg_rd_value[STATUS_IRQ_BIT] = reg_irq_q;
          reg_rd_value[STATUS_SWAP_PENDING_BIT] = reg_swap_busy;
          reg_dec_err = pwrite;
        end
        REG_IRQ_STATUS: begin
          reg_rd_value[IRQ_W-1:0] = reg_irq_status_q;
          reg_dec_kind[WR_IRQ_STATUS] = 1'b1;
        end
        REG_IRQ_ENABLE: begin
          reg_rd_value[IRQ_W-1:0] = reg_irq_enable_q;
          reg_dec_kind[WR_IRQ_ENABLE] = 1'b1;
        end
        REG_FRAME: begin
          reg_rd_value = chz_frame_newest;
          reg_dec_err  = pwrite;
        end
        REG_SWAP: begin
          reg_rd_value[SWAP_REQUEST_BIT] = reg_swap_busy;
          reg_rd_value[SWAP_COUNT_LSB+:SWAPC_W] = chz_swap_cnt;
          reg_dec_err = pwrite & pwdata[SWAP_REQUEST_BIT] & reg_swap_busy;
          reg_dec_kind[WR_SWAP] = 1'b1;
        end
        REG_CH_ENABLE: begin
          reg_rd_value[NUM_CH-1:0]   = reg_ch_en_q;
          reg_dec_kind[WR_CH_ENABLE] = 1'b1;
        end
        REG_COMMIT: begin
          reg_dec_err = pwrite & (|(pwdata[NUM_CH-1:0] & reg_held));
          reg_dec_kind[WR_COMMIT] = 1'b1;
        end
        REG_COMMIT_READY: begin
          reg_rd_value[NUM_CH-1:0] = ~reg_held;
          reg_dec_err = pwrite;
        end
        REG_ACTIVE: begin
          reg_rd_value[ID_W:0] = ctx_active_cnt;
          reg_dec_err = pwrite;
        end
        REG_ACQ_PRE_THRESH: begin
          reg_rd_value[THR_W-1:0] = reg_pre_thresh_q;
          reg_dec_kind[WR_PRE_THRESH] = 1'b1;
        end
        REG_ACQ_DET_THRESH: begin
          reg_rd_value[THR_W-1:0] = reg_det_thresh_q;
          reg_dec_kind[WR_DET_THRESH] = 1'b1;
        end
        REG_ACQ_CONF_THRESH: begin
          reg_rd_value[THR_W-1:0] = reg_conf_thresh_q;
          reg_dec_kind[WR_CONF_THRESH] = 1'b1;
        end
        REG_CNT_CONFIRM: begin
          reg_rd_value = reg_cnt_confirm_q;
          reg_dec_err  = pwrite;
        end
        REG_CNT_DROP: begin
          reg_rd_value = reg_cnt_drop_q;
          reg_dec_err  = pwrite;
        end
        REG_CNT_DUPLICATE: begin
          reg_rd_value = reg_cnt_dup_q;
          reg_dec_err  = pwrite;
        end
        REG_CNT_RING_TRUNC: begin
          reg_rd_value = reg_cnt_trunc_q;
          reg_dec_err  = pwrite;
        end
        REG_CNT_RECORD: begin
          reg_rd_value = reg_cnt_record_q;
          reg_dec_err  = pwrite;
        end
        REG_CNT_OVERRUN: begin
          reg_rd_value = reg_cnt_overrun_q;
          reg_dec_err  = pwrite;
        end
        REG_CNT_COMMIT: begin
          reg_rd_value = reg_cnt_commit_q;
          reg_dec_err  = pwrite;
        end
        REG_CNT_ABORT: begin
          reg_rd_value = reg_cnt_abort_q;
          reg_dec_err  = pwrite;
        end
        default: reg_dec_err = 1'b1;
      endcase
    end else if (reg_addr_chan && reg_chan_mapped) begin
      case (reg_addr_word)
        CH_SHADOW_CFG: begin
          reg_rd_value = reg_shadow_cfg[32*reg_addr_ch+:32];
          reg_dec_err = pwrite & reg_cfg_bad;
          reg_dec_kind[WR_SHADOW_CFG] = 1'b1;
        end
        CH_SHADOW_SYNC: begin
          reg_rd_value = reg_shadow_sync[32*reg_addr_ch+:32];
          reg_dec_kind[WR_SHADOW_SYNC] = 1'b1;
        end
        CH_CUR_CFG: begin
          reg_rd_value = reg_cur_cfg[32*reg_addr_ch+:32];
          reg_dec_err  = pwrite;
        end
        CH_CUR_SYNC: begin
          reg_rd_value = reg_cur_sync[32*reg_addr_ch+:32];
          reg_dec_err  = pwrite;
        end
        CH_CUR_STATE: begin
          reg_rd_value[STATE_EPOCH_LSB+:EPOCH_W] = reg_cur_epoch[EPOCH_W*reg_addr_ch+:EPOCH_W];
          reg_rd_value[STATE_HELD_BIT] = reg_held[reg_addr_ch];
          reg_rd_value[STATE_ENABLED_BIT] = reg_eff_en_q[reg_addr_ch];
          reg_rd_value[STATE_PREV_EPOCH_LSB+:EPOCH_W] = reg_prev_epoch[EPOCH_W*reg_addr_ch+:EPOCH_W];
          reg_dec_err = pwrite;
        end
        CH_CUR_FRAME: begin
          reg_rd_value = reg_commit_frame[FRAME_W*reg_addr_ch+:FRAME_W];
          reg_dec_err  = pwrite;
        end
        CH_PREV_CFG: begin
          reg_rd_value = reg_prev_cfg[32*reg_addr_ch+:32];
          reg_dec_err  = pwrite;
        end
        CH_PREV_SYNC: begin
          reg_rd_value = reg_prev_sync[32*reg_addr_ch+:32];
          reg_dec_err  = pwrite;
        end
      endcase
    end else if (reg_addr_coef && reg_coef_mapped) begin
      reg_dec_err = pwrite & reg_swap_busy;
      reg_dec_kind[WR_COEF] = 1'b1;
    end else begin
      reg_dec_err = 1'b1;
    end

    // Refuse unaligned and partial accesses
    if (paddr[1:0] != 2'd0) reg_dec_err = 1'b1;
    if (pwrite && pstrb != 4'hF) reg_dec_err = 1'b1;
  end

  // Capture read data, response and write target
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_pready_q  <= 1'b0;
      reg_armed_q   <= 1'b0;
      reg_prdata_q  <= 32'd0;
      reg_pslverr_q <= 1'b0;
      reg_wr_kind_q <= {WR_KINDS{1'b0}};
      reg_wr_ch_q   <= {CH_W{1'b0}};
      reg_wdata_q   <= 32'd0;
      reg_wr_coef_q <= {COEF_ADDR_W{1'b0}};
    end else begin
      reg_pready_q <= 1'b1;
      if (reg_capture) begin
        reg_armed_q   <= 1'b1;
        reg_prdata_q  <= (pwrite | reg_dec_err) ? 32'd0 : reg_rd_value;
        reg_pslverr_q <= reg_dec_err;
        reg_wr_kind_q <= (pwrite & ~reg_dec_err) ? reg_dec_kind : {WR_KINDS{1'b0}};
        reg_wr_ch_q   <= reg_addr_ch;
        reg_wdata_q   <= pwdata;
        reg_wr_coef_q <= {{(COEF_ADDR_W - 10) {1'b0}}, reg_addr_coef_idx};
      end else if (reg_access_done) begin
        reg_armed_q   <= 1'b0;
        reg_pslverr_q <= 1'b0;
      end
    end
  end

  assign pready = reg_pready_q;
  assign prdata = reg_prdata_q;
  assign pslverr = reg_pslverr_q;

  // Compute the next enables and the falling effective enables
  assign reg_enable_next = reg_fire[WR_CTRL] ? reg_wdata_q[CTRL_ENABLE_BIT] : reg_enable_q;
  assign reg_ch_en_next = reg_fire[WR_CH_ENABLE] ? reg_wdata_q[NUM_CH-1:0] : reg_ch_en_q;
  assign reg_eff_en_next = reg_ch_en_next & {NUM_CH{reg_enable_next}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_enable_q <= 1'b0;
      reg_dc_bypass_q <= 1'b0;
      reg_dc_shift_q <= DC_SHIFT_RESET;
      reg_ch_en_q <= {NUM_CH{1'b0}};
      reg_eff_en_q <= {NUM_CH{1'b0}};
      reg_ch_disable_q <= {NUM_CH{1'b0}};
      reg_pre_thresh_q <= ACQ_PRE_THRESH_RESET;
      reg_det_thresh_q <= ACQ_DET_THRESH_RESET;
      reg_conf_thresh_q <= ACQ_CONF_THRESH_RESET;
    end else begin
      reg_enable_q <= reg_enable_next;
      reg_ch_en_q <= reg_ch_en_next;
      reg_eff_en_q <= reg_eff_en_next;
      reg_ch_disable_q <= reg_eff_en_q & ~reg_eff_en_next;
      if (reg_fire[WR_CTRL]) begin
        reg_dc_bypass_q <= reg_wdata_q[CTRL_DC_BYPASS_BIT];
        reg_dc_shift_q  <= reg_wdata_q[CTRL_DC_SHIFT_LSB+:DC_SHIFT_W];
      end
      if (reg_fire[WR_PRE_THRESH]) reg_pre_thresh_q <= reg_wdata_q[THR_W-1:0];
      if (reg_fire[WR_DET_THRESH]) reg_det_thresh_q <= reg_wdata_q[THR_W-1:0];
      if (reg_fire[WR_CONF_THRESH]) reg_conf_thresh_q <= reg_wdata_q[THR_W-1:0];
    end
  end

  assign reg_dc_bypass = reg_dc_bypass_q;
  assign reg_dc_shift = reg_dc_shift_q;
  assign reg_ch_enable = reg_eff_en_q;
  assign reg_ch_disable = reg_ch_disable_q;
  assign reg_acq_pre_thresh = reg_pre_thresh_q;
  assign reg_acq_det_thresh = reg_det_thresh_q;
  assign reg_acq_conf_thresh = reg_conf_thresh_q;

  // Coefficient writes and swap requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_coef_valid_q <= 1'b0;
      reg_coef_addr_q <= {COEF_ADDR_W{1'b0}};
      reg_coef_data_q <= {COEF_W{1'b0}};
      reg_swap_req_q <= 1'b0;
      reg_swap_busy_d_q <= 1'b0;
    end else begin
      reg_coef_valid_q <= reg_fire[WR_COEF];
      if (reg_fire[WR_COEF]) begin
        reg_coef_addr_q <= reg_wr_coef_q;
        reg_coef_data_q <= reg_wdata_q[COEF_W-1:0];
      end
      reg_swap_req_q <= reg_fire[WR_SWAP] & reg_wdata_q[SWAP_REQUEST_BIT];
      reg_swap_busy_d_q <= reg_swap_busy;
    end
  end

  assign reg_coef_wr_valid = reg_coef_valid_q;
  assign reg_coef_wr_addr = reg_coef_addr_q;
  assign reg_coef_wr_data = reg_coef_data_q;
  assign reg_swap_req = reg_swap_req_q;
  assign reg_swap_done = reg_swap_busy_d_q & ~reg_swap_busy;

  // Commit of a channel set
  assign reg_commit_set = reg_fire[WR_COMMIT] ? reg_wdata_q[NUM_CH-1:0] : {NUM_CH{1'b0}};
  assign reg_commit_fire = |reg_commit_set;
  assign reg_commit_stamp = chz_frame_newest + 32'd1;

  // The newest frame steps by one, so a hold ends on the frame whose age
  // equals the limit and one shared subtraction serves every channel
  assign reg_release_frame = chz_frame_newest - HOLD_LIMIT;

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      reg [31:0] shadow_cfg_q;
      reg [31:0] shadow_sync_q;
      reg [31:0] cur_cfg_q;
      reg [31:0] cur_sync_q;
      reg [31:0] prev_cfg_q;
      reg [31:0] prev_sync_q;
      reg [EPOCH_W-1:0] cur_epoch_q;
      reg [EPOCH_W-1:0] prev_epoch_q;
      reg [FRAME_W-1:0] commit_frame_q;
      reg held_q;
      wire aged;
      wire selected;
      localparam [CH_W-1:0] INDEX = ch;

      assign selected = (reg_wr_ch_q == INDEX);
      assign aged = (commit_frame_q == reg_release_frame);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow_cfg_q <= SHADOW_CFG_RESET;
          shadow_sync_q <= SHADOW_SYNC_RESET;
          cur_cfg_q <= SHADOW_CFG_RESET;
          cur_sync_q <= SHADOW_SYNC_RESET;
          prev_cfg_q <= SHADOW_CFG_RESET;
          prev_sync_q <= SHADOW_SYNC_RESET;
          cur_epoch_q <= {EPOCH_W{1'b0}};
          prev_epoch_q <= {EPOCH_W{1'b0}};
          commit_frame_q <= {FRAME_W{1'b0}};
          held_q <= 1'b0;
        end else begin
          // Shadow writes
          if (reg_fire[WR_SHADOW_CFG] && selected) shadow_cfg_q <= reg_wdata_q;
          if (reg_fire[WR_SHADOW_SYNC] && selected) shadow_sync_q <= reg_wdata_q;

          // Move the banks on a commit, otherwise age the commit frame
          if (reg_commit_set[ch]) begin
            prev_cfg_q <= cur_cfg_q;
            prev_sync_q <= cur_sync_q;
            prev_epoch_q <= cur_epoch_q;
            cur_cfg_q <= shadow_cfg_q;
            cur_sync_q <= shadow_sync_q;
            cur_epoch_q <= cur_epoch_q + 8'd1;
            commit_frame_q <= reg_commit_stamp;
            held_q <= 1'b1;
          end else if (held_q && aged) begin
            held_q <= 1'b0;
          end
        end
      end

      assign reg_shadow_cfg[32*ch+:32] = shadow_cfg_q;
      assign reg_shadow_sync[32*ch+:32] = shadow_sync_q;
      assign reg_cur_cfg[32*ch+:32] = cur_cfg_q;
      assign reg_cur_sync[32*ch+:32] = cur_sync_q;
      assign reg_prev_cfg[32*ch+:32] = prev_cfg_q;
      assign reg_prev_sync[32*ch+:32] = prev_sync_q;
      assign reg_cur_epoch[EPOCH_W*ch+:EPOCH_W] = cur_epoch_q;
      assign reg_prev_epoch[EPOCH_W*ch+:EPOCH_W] = prev_epoch_q;
      assign reg_commit_frame[FRAME_W*ch+:FRAME_W] = commit_frame_q;
      assign reg_held[ch] = held_q;
    end
  endgenerate

  // Snapshot lookup, current bank unless the preamble began before the commit
  assign reg_snap_idx = ctx_snap_ch[CH_W-1:0];
  assign reg_snap_cf = reg_commit_frame[FRAME_W*reg_snap_idx+:FRAME_W];
  assign reg_snap_age = ctx_snap_frame - reg_snap_cf;
  assign reg_snap_use_cur = ~reg_held[reg_snap_idx] | ~reg_snap_age[FRAME_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_snap_cfg_q   <= {CFG_W{1'b0}};
      reg_snap_epoch_q <= {EPOCH_W{1'b0}};
    end else if (ctx_snap_req) begin
      if (reg_snap_use_cur) begin
        reg_snap_cfg_q   <= {reg_cur_sync[32*reg_snap_idx+:32], reg_cur_cfg[32*reg_snap_idx+:32]};
        reg_snap_epoch_q <= reg_cur_epoch[EPOCH_W*reg_snap_idx+:EPOCH_W];
      end else begin
        reg_snap_cfg_q   <= {reg_prev_sync[32*reg_snap_idx+:32], reg_prev_cfg[32*reg_snap_idx+:32]};
        reg_snap_epoch_q <= reg_prev_epoch[EPOCH_W*reg_snap_idx+:EPOCH_W];
      end
    end
  end

  assign reg_snap_cfg   = reg_snap_cfg_q;
  assign reg_snap_epoch = reg_snap_epoch_q;

  // Event counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_cnt_confirm_q <= {CNT_W{1'b0}};
      reg_cnt_drop_q <= {CNT_W{1'b0}};
      reg_cnt_dup_q <= {CNT_W{1'b0}};
      reg_cnt_trunc_q <= {CNT_W{1'b0}};
      reg_cnt_record_q <= {CNT_W{1'b0}};
      reg_cnt_overrun_q <= {CNT_W{1'b0}};
      reg_cnt_commit_q <= {CNT_W{1'b0}};
      reg_cnt_abort_q <= {CNT_W{1'b0}};
    end else begin
      if (acq_conf_evt) reg_cnt_confirm_q <= reg_cnt_confirm_q + 32'd1;
      if (ctx_drop_evt) reg_cnt_drop_q <= reg_cnt_drop_q + 32'd1;
      if (acq_dup_evt) reg_cnt_dup_q <= reg_cnt_dup_q + 32'd1;
      if (ctx_ring_trunc_evt) reg_cnt_trunc_q <= reg_cnt_trunc_q + 32'd1;
      if (out_rec_evt) reg_cnt_record_q <= reg_cnt_record_q + 32'd1;
      if (in_ovr_evt) reg_cnt_overrun_q <= reg_cnt_overrun_q + 32'd1;
      if (reg_commit_fire) reg_cnt_commit_q <= reg_cnt_commit_q + 32'd1;
      if (ctx_abort_evt) reg_cnt_abort_q <= reg_cnt_abort_q + 32'd1;
    end
  end

  // Interrupt status, a new event wins over a clear
  assign reg_irq_events[IRQ_RECORD_BIT] = out_rec_evt;
  assign reg_irq_events[IRQ_DROP_BIT] = ctx_drop_evt;
  assign reg_irq_events[IRQ_OVERRUN_BIT] = in_ovr_evt;
  assign reg_irq_events[IRQ_RING_TRUNC_BIT] = ctx_ring_trunc_evt;
  assign reg_irq_events[IRQ_SWAP_DONE_BIT] = reg_swap_done;
  assign reg_irq_events[IRQ_DUPLICATE_BIT] = acq_dup_evt;
  assign reg_irq_events[IRQ_CONFIRM_BIT] = acq_conf_evt;
  assign reg_irq_events[IRQ_ABORT_BIT] = ctx_abort_evt;

  assign reg_irq_clear = reg_fire[WR_IRQ_STATUS] ? reg_wdata_q[IRQ_W-1:0] : {IRQ_W{1'b0}};
  assign reg_irq_status_next = (reg_irq_status_q & ~reg_irq_clear) | reg_irq_events;
  assign reg_irq_enable_next = reg_fire[WR_IRQ_ENABLE] ? reg_wdata_q[IRQ_W-1:0] : reg_irq_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_status_q <= {IRQ_W{1'b0}};
      reg_irq_enable_q <= {IRQ_W{1'b0}};
      reg_irq_q <= 1'b0;
    end else begin
      reg_irq_status_q <= reg_irq_status_next;
      reg_irq_enable_q <= reg_irq_enable_next;
      reg_irq_q <= |(reg_irq_status_next & reg_irq_enable_next);
    end
  end

  assign irq = reg_irq_q;

endmodule
