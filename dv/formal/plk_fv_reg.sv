// Register file proof harness

module plk_fv_reg (
    clk,
    rst_n,
    any_start,
    any_pick,
    any_ch,
    any_write,
    any_full_strb,
    any_strb,
    any_addr,
    any_data,
    any_tick,
    any_snap_req,
    any_snap_ch,
    any_snap_near,
    any_snap_frame,
    any_swap_pending,
    any_swap_cnt
);

  parameter NUM_CH = 2;
  parameter NUM_CTX = 4;
  parameter ACQ_N = 16;
  parameter CHIRP_N = 4;
  parameter MAX_PILOT_SPACING = 128;
  parameter MAX_PAYLOAD = 16;

  /* verilator lint_off UNUSEDPARAM */
  `include "plk_params.vh"
  `include "plk_defs.vh"
  `include "plk_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input any_start;
  input [2:0] any_pick;
  input any_ch;
  input any_write;
  input any_full_strb;
  input [3:0] any_strb;
  input [APB_AW-1:0] any_addr;
  input [31:0] any_data;
  input any_tick;
  input any_snap_req;
  input any_snap_ch;
  input any_snap_near;
  input [FRAME_W-1:0] any_snap_frame;
  input any_swap_pending;
  input [SWAPC_W-1:0] any_swap_cnt;

  localparam PHASE_IDLE = 2'd0;
  localparam PHASE_SETUP = 2'd1;
  localparam PHASE_ACCESS = 2'd2;

  // Pick an address, mostly commit and channel registers
  wire [APB_AW-1:0] channel_base = REG_CH_BASE + (any_ch ? REG_CH_STRIDE : 16'd0);
  reg [APB_AW-1:0] pick_addr;
  reg [31:0] pick_data;

  always @(*) begin
    pick_data = any_data;
    case (any_pick)
      3'd0, 3'd7: pick_addr = REG_COMMIT;
      3'd1: begin
        pick_addr = channel_base + REG_CH_SHADOW_CFG;
        pick_data = {
          any_data[31:30] == 2'd0 ? 12'd1 : {8'd0, any_data[23:20]},
          2'd0,
          5'd1,
          any_data[4:0],
          3'd0,
          any_data[4:0]
        };
      end
      3'd2: pick_addr = channel_base + REG_CH_SHADOW_SYNC;
      3'd3: pick_addr = channel_base + {11'd0, any_data[4:2], 2'd0};
      3'd4: pick_addr = REG_COMMIT_READY;
      3'd5: pick_addr = channel_base + REG_CH_SHADOW_CFG;
      default: pick_addr = any_addr;
    endcase
  end

  // APB master
  reg [1:0] phase_q;
  reg [APB_AW-1:0] paddr_q;
  reg pwrite_q;
  reg [31:0] pwdata_q;
  reg [3:0] pstrb_q;
  wire pready;
  wire next_setup = any_start && (phase_q == PHASE_IDLE || (phase_q == PHASE_ACCESS && pready));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q  <= PHASE_IDLE;
      paddr_q  <= {APB_AW{1'b0}};
      pwrite_q <= 1'b0;
      pwdata_q <= 32'd0;
      pstrb_q  <= 4'd0;
    end else begin
      if (next_setup) begin
        phase_q  <= PHASE_SETUP;
        paddr_q  <= pick_addr;
        pwrite_q <= any_write;
        pwdata_q <= pick_data;
        pstrb_q  <= any_full_strb ? 4'hF : any_strb;
      end else if (phase_q == PHASE_SETUP) begin
        phase_q <= PHASE_ACCESS;
      end else if (phase_q == PHASE_ACCESS && pready) begin
        phase_q <= PHASE_IDLE;
      end
    end
  end

  // Newest frame steps by one from all ones
  reg [FRAME_W-1:0] newest_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) newest_q <= {FRAME_W{1'b1}};
    else if (any_tick) newest_q <= newest_q + 1'b1;
  end

  wire [FRAME_W-1:0] snap_frame = any_snap_near ?
      newest_q + {{(FRAME_W - 4) {any_snap_frame[3]}}, any_snap_frame[3:0]} : any_snap_frame;

  wire [31:0] prdata;
  wire pslverr;
  wire irq;
  wire reg_dc_bypass;
  wire [DC_SHIFT_W-1:0] reg_dc_shift;
  wire [NUM_CH-1:0] reg_ch_enable;
  wire [NUM_CH-1:0] reg_ch_disable;
  wire [THR_W-1:0] reg_acq_pre_thresh;
  wire [THR_W-1:0] reg_acq_det_thresh;
  wire [THR_W-1:0] reg_acq_conf_thresh;
  wire reg_coef_wr_valid;
  wire [COEF_ADDR_W-1:0] reg_coef_wr_addr;
  wire [COEF_W-1:0] reg_coef_wr_data;
  wire reg_swap_req;
  wire [CFG_W-1:0] reg_snap_cfg;
  wire [EPOCH_W-1:0] reg_snap_epoch;

  plk_reg #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_reg (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr_q),
      .psel(phase_q != PHASE_IDLE),
      .penable(phase_q == PHASE_ACCESS),
      .pwrite(pwrite_q),
      .pwdata(pwdata_q),
      .pstrb(pstrb_q),
      .pprot(3'd0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .reg_dc_bypass(reg_dc_bypass),
      .reg_dc_shift(reg_dc_shift),
      .reg_ch_enable(reg_ch_enable),
      .reg_ch_disable(reg_ch_disable),
      .reg_acq_pre_thresh(reg_acq_pre_thresh),
      .reg_acq_det_thresh(reg_acq_det_thresh),
      .reg_acq_conf_thresh(reg_acq_conf_thresh),
      .reg_coef_wr_valid(reg_coef_wr_valid),
      .reg_coef_wr_addr(reg_coef_wr_addr),
      .reg_coef_wr_data(reg_coef_wr_data),
      .reg_swap_req(reg_swap_req),
      .chz_swap_pending(any_swap_pending),
      .chz_swap_cnt(any_swap_cnt),
      .chz_frame_tick(any_tick),
      .chz_frame_newest(newest_q),
      .ctx_snap_req(any_snap_req),
      .ctx_snap_ch({{(CHN_W - 1) {1'b0}}, any_snap_ch}),
      .ctx_snap_frame(snap_frame),
      .reg_snap_cfg(reg_snap_cfg),
      .reg_snap_epoch(reg_snap_epoch),
      .in_ovr_evt(1'b0),
      .acq_conf_evt(1'b0),
      .acq_dup_evt(1'b0),
      .ctx_drop_evt(1'b0),
      .ctx_ring_trunc_evt(1'b0),
      .ctx_abort_evt(1'b0),
      .ctx_active_cnt({(ID_W + 1) {1'b0}}),
      .out_rec_evt(1'b0)
  );

`ifdef FORMAL
  // Start every trace in reset
  reg formal_init = 1'b1;

  always @(posedge clk) formal_init <= 1'b0;

  always @(*) if (formal_init) assume (!rst_n);
`endif

endmodule
