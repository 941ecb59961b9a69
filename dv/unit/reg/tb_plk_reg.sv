// Register file unit test

`timescale 1ns / 1ps

// APB host port
interface reg_bus_if (
    input logic clk
);
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic abort;
endinterface

// Check tally shared by the model and the sequences
class tally;
  static int unsigned passed = 0;
  static int unsigned failed = 0;
  static longint cycles = 0;

  static function void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 30) $display("  FAIL at cycle %0d: %s", cycles, what);
    end
  endfunction
endclass

// APB host
class apb_host;
  virtual reg_bus_if vif;

  function new(virtual reg_bus_if vif);
    this.vif = vif;
  endfunction

  // Drive a setup phase and wait for its edge
  task setup(input bit write, input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= data;
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'($urandom);
    @(posedge vif.clk);
  endtask

  // Drive the access phase until pready, giving up after a few cycles
  task complete(output bit [31:0] rdata, output bit err, output int waits);
    vif.penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge vif.clk);
      waits++;
    end while (!vif.pready && waits < 8 && !vif.abort);
    rdata = vif.prdata;
    err   = vif.pslverr;
    park();
  endtask

  task park();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task access (input bit write, input bit [15:0] addr, input bit [31:0] data, input bit [3:0] strb,
               output bit [31:0] rdata, output bit err);
    int waits;
    setup(write, addr, data, strb);
    complete(rdata, err, waits);
  endtask

  task wr(input bit [15:0] addr, input bit [31:0] data);
    bit [31:0] rdata;
    bit err;
    access (1'b1, addr, data, 4'hF, rdata, err);
  endtask

  task rd(input bit [15:0] addr, output bit [31:0] data);
    bit err;
    access (1'b0, addr, 32'd0, 4'h0, data, err);
  endtask

  // Access that must be refused or accepted
  task expect_err(input bit write, input bit [15:0] addr, input bit [31:0] data,
                  input bit [3:0] strb, input bit want, input string what);
    bit [31:0] rdata;
    bit err;
    access (write, addr, data, strb, rdata, err);
    tally::check(err == want, $sformatf("%s: pslverr %b, expected %b", what, err, want));
  endtask

  task expect_read(input bit [15:0] addr, input bit [31:0] want, input string what);
    bit [31:0] data;
    rd(addr, data);
    tally::check(data == want, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, want));
  endtask

  task idle(int n);
    repeat (n) @(posedge vif.clk);
  endtask
endclass

module tb_plk_reg;

  parameter int NUM_CH = 32;
  parameter int NUM_CTX = 64;
  parameter int ACQ_N = 512;
  parameter int CHIRP_N = 512;
  parameter int MAX_PILOT_SPACING = 512;
  parameter int MAX_PAYLOAD = 2048;
  parameter int SEED = 1;

  localparam int HOLD = 11 * CHIRP_N + 2 * ACQ_N;
  localparam int COEFS = 12 * NUM_CH;
  localparam longint WATCHDOG = 2_000_000;

  // Addresses and reset values from the register chapter
  localparam bit [15:0] A_ID = 16'h0000;
  localparam bit [15:0] A_BUILD = 16'h0004;
  localparam bit [15:0] A_CTRL = 16'h0008;
  localparam bit [15:0] A_STATUS = 16'h000C;
  localparam bit [15:0] A_IRQ_STATUS = 16'h0010;
  localparam bit [15:0] A_IRQ_ENABLE = 16'h0014;
  localparam bit [15:0] A_FRAME = 16'h0018;
  localparam bit [15:0] A_SWAP = 16'h001C;
  localparam bit [15:0] A_CH_ENABLE = 16'h0020;
  localparam bit [15:0] A_COMMIT = 16'h0024;
  localparam bit [15:0] A_COMMIT_READY = 16'h0028;
  localparam bit [15:0] A_ACTIVE = 16'h002C;
  localparam bit [15:0] A_PRE = 16'h0030;
  localparam bit [15:0] A_DET = 16'h0034;
  localparam bit [15:0] A_CONF = 16'h0038;
  localparam bit [15:0] A_CNT = 16'h0040;
  localparam bit [15:0] A_CH = 16'h0400;
  localparam bit [15:0] A_COEF = 16'h1000;
  localparam bit [31:0] CFG_RESET = 32'h1000_800C;
  localparam bit [31:0] SYNC_RESET = 32'h1ACF_FC1D;
  localparam bit [31:0] ID_VALUE = 32'h504C_4B52;
  localparam bit [15:0] PRE_RESET = 16'h0100;
  localparam bit [15:0] DET_RESET = 16'h00C0;
  localparam bit [15:0] CONF_RESET = 16'h00C0;

  localparam bit [15:0] A_RO_LIST[14] = '{
      A_ID,
      A_BUILD,
      A_STATUS,
      A_FRAME,
      A_COMMIT_READY,
      A_ACTIVE,
      A_CNT,
      A_CNT + 16'h04,
      A_CNT + 16'h08,
      A_CNT + 16'h0C,
      A_CNT + 16'h10,
      A_CNT + 16'h14,
      A_CNT + 16'h18,
      A_CNT + 16'h1C
  };
  localparam int CFG_RESERVED[5] = '{5, 6, 7, 18, 19};
  localparam bit [31:0] ALL_CH = (NUM_CH == 32) ? 32'hFFFF_FFFF : ((32'd1 << NUM_CH) - 1);

  localparam int EV_RECORD = 0;
  localparam int EV_DROP = 1;
  localparam int EV_OVERRUN = 2;
  localparam int EV_TRUNC = 3;
  localparam int EV_DUP = 5;
  localparam int EV_CONFIRM = 6;
  localparam int EV_ABORT = 7;

  // Clock, reset and ports
  logic clk = 1'b0;
  logic rst_n;
  logic irq;
  logic reg_dc_bypass;
  logic [3:0] reg_dc_shift;
  logic [NUM_CH-1:0] reg_ch_enable;
  logic [NUM_CH-1:0] reg_ch_disable;
  logic [15:0] reg_acq_pre_thresh;
  logic [15:0] reg_acq_det_thresh;
  logic [15:0] reg_acq_conf_thresh;
  logic reg_coef_wr_valid;
  logic [11:0] reg_coef_wr_addr;
  logic [15:0] reg_coef_wr_data;
  logic reg_swap_req;
  logic chz_swap_pending;
  logic [7:0] chz_swap_cnt;
  logic chz_frame_tick;
  logic [31:0] chz_frame_newest;
  logic ctx_snap_req;
  logic [4:0] ctx_snap_ch;
  logic [31:0] ctx_snap_frame;
  logic [63:0] reg_snap_cfg;
  logic [7:0] reg_snap_epoch;
  logic [7:0] events;
  logic [6:0] ctx_active_cnt;

  always #1.5 clk = ~clk;

  reg_bus_if bus (.clk(clk));
  apb_host host;

  plk_reg #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(bus.paddr),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pprot(bus.pprot),
      .prdata(bus.prdata),
      .pready(bus.pready),
      .pslverr(bus.pslverr),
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
      .chz_swap_pending(chz_swap_pending),
      .chz_swap_cnt(chz_swap_cnt),
      .chz_frame_tick(chz_frame_tick),
      .chz_frame_newest(chz_frame_newest),
      .ctx_snap_req(ctx_snap_req),
      .ctx_snap_ch(ctx_snap_ch),
      .ctx_snap_frame(ctx_snap_frame),
      .reg_snap_cfg(reg_snap_cfg),
      .reg_snap_epoch(reg_snap_epoch),
      .in_ovr_evt(events[EV_OVERRUN]),
      .acq_conf_evt(events[EV_CONFIRM]),
      .acq_dup_evt(events[EV_DUP]),
      .ctx_drop_evt(events[EV_DROP]),
      .ctx_ring_trunc_evt(events[EV_TRUNC]),
      .ctx_abort_evt(events[EV_ABORT]),
      .ctx_active_cnt(ctx_active_cnt),
      .out_rec_evt(events[EV_RECORD])
  );

  // Stimulus knobs
  int frame_period = 0;
  int event_percent = 0;
  int snap_percent = 0;
  int swap_delay_max = 20;
  bit [7:0] force_events = 8'h00;
  bit snap_force = 1'b0;
  int snap_force_ch;
  bit [31:0] snap_force_frame;
  bit frame_jump_req = 1'b0;
  bit [31:0] frame_jump_value;
  int frame_div = 0;
  int swap_wait = 0;

  // Filter bank stand-in: frames, swaps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_frame_newest <= 32'hFFFF_FFFF;
      chz_frame_tick <= 1'b0;
      chz_swap_pending <= 1'b0;
      chz_swap_cnt <= 8'd0;
      frame_div <= 0;
    end else begin
      chz_frame_tick <= 1'b0;
      if (frame_jump_req) begin
        chz_frame_newest <= frame_jump_value;
        frame_jump_req   <= 1'b0;
      end else if (frame_period != 0) begin
        if (frame_div + 1 >= frame_period) begin
          frame_div <= 0;
          chz_frame_newest <= chz_frame_newest + 1;
          chz_frame_tick <= 1'b1;
        end else frame_div <= frame_div + 1;
      end
      if (reg_swap_req) begin
        chz_swap_pending <= 1'b1;
        swap_wait <= $urandom_range(0, swap_delay_max);
      end else if (chz_swap_pending) begin
        if (swap_wait == 0) begin
          chz_swap_pending <= 1'b0;
          chz_swap_cnt <= chz_swap_cnt + 8'd1;
        end else swap_wait <= swap_wait - 1;
      end
    end
  end

  // Events, activity count and snapshot requests, driven mid-cycle
  always @(negedge clk) begin
    bit [7:0] random_events;
    for (int i = 0; i < 8; i++) random_events[i] = ($urandom_range(0, 99) < event_percent);
    random_events[4] = 1'b0;
    events <= rst_n ? (random_events | force_events) : 8'h00;
    force_events = 8'h00;
    if ($urandom_range(0, 99) < event_percent) ctx_active_cnt <= 7'($urandom_range(0, NUM_CTX));
    if (snap_force) begin
      ctx_snap_req <= 1'b1;
      ctx_snap_ch <= 5'(snap_force_ch);
      ctx_snap_frame <= snap_force_frame;
      snap_force = 1'b0;
    end else if (rst_n && $urandom_range(0, 99) < snap_percent) begin
      int ch;
      ch = $urandom_range(0, NUM_CH - 1);
      ctx_snap_req <= 1'b1;
      ctx_snap_ch <= 5'(ch);
      ctx_snap_frame <= snap_frame_near(ch);
    end else begin
      ctx_snap_req <= 1'b0;
      ctx_snap_ch <= 5'($urandom);
      ctx_snap_frame <= $urandom;
    end
  end

  // Reference model state
  bit m_pready, m_armed, m_exp_err;
  bit [31:0] m_exp_rdata;
  bit m_op_write;
  bit [15:0] m_op_addr;
  bit [31:0] m_op_data;
  bit m_enable, m_bypass;
  bit [3:0] m_shift;
  bit [NUM_CH-1:0] m_ch_en, m_eff, m_disable, m_held;
  bit [15:0] m_pre, m_det, m_conf;
  bit [7:0] m_ist, m_ien;
  bit m_irq;
  bit [31:0] m_cnt[8];
  bit [31:0] m_sh_cfg[NUM_CH], m_sh_sync[NUM_CH];
  bit [31:0] m_cur_cfg[NUM_CH], m_cur_sync[NUM_CH], m_prev_cfg[NUM_CH], m_prev_sync[NUM_CH];
  bit [7:0] m_cur_ep[NUM_CH], m_prev_ep[NUM_CH];
  bit [31:0] m_cf[NUM_CH];
  bit m_swap_req, m_busy_d;
  bit m_coef_v;
  bit [11:0] m_coef_a;
  bit [15:0] m_coef_d;
  bit [63:0] m_snap_cfg;
  bit [7:0] m_snap_ep;
  bit m_snap_seen;

  function automatic bit [31:0] snap_frame_near(int ch);
    int pick;
    pick = $urandom_range(0, 3);
    if (pick == 0) return $urandom;
    return m_cf[ch] + 32'($signed($urandom_range(0, 8)) - 4);
  endfunction

  function automatic bit cfg_legal(bit [31:0] v);
    int ps, pay;
    ps  = int'(v[17:8]);
    pay = int'(v[31:20]);
    if (v[7:5] != 0 || v[19:18] != 0) return 0;
    if (ps < 32 || ps > MAX_PILOT_SPACING) return 0;
    if (pay < 1 || pay > MAX_PAYLOAD) return 0;
    return 1;
  endfunction

  // Decode one transfer against the model state
  function automatic void m_decode(input bit write, input bit [15:0] addr, input bit [31:0] data,
                                   input bit [3:0] strb, input bit busy, input bit [31:0] frame,
                                   input bit [7:0] swaps, input bit [6:0] active,
                                   output bit [31:0] rd, output bit err);
    bit mapped, read_only;
    int word, ch, reg_index;
    rd = 0;
    mapped = 0;
    read_only = 0;
    err = 0;
    if (addr < 16'h0400) begin
      word = int'(addr[9:2]);
      mapped = 1;
      read_only = 1;
      case (word)
        0: rd = ID_VALUE;
        1:
        rd = {
          4'd0,
          4'($clog2(MAX_PAYLOAD)),
          4'($clog2(MAX_PILOT_SPACING)),
          4'($clog2(ACQ_N)),
          8'(NUM_CTX),
          8'(NUM_CH)
        };
        2: begin
          rd = {24'd0, m_shift, 2'd0, m_bypass, m_enable};
          read_only = 0;
          if (write && data[7:4] < 4) err = 1;
        end
        3: rd = {30'd0, busy, m_irq};
        4: begin
          rd = {24'd0, m_ist};
          read_only = 0;
        end
        5: begin
          rd = {24'd0, m_ien};
          read_only = 0;
        end
        6: rd = frame;
        7: begin
          rd = {16'd0, swaps, 7'd0, busy};
          read_only = 0;
          if (write && data[0] && busy) err = 1;
        end
        8: begin
          rd = 32'(m_ch_en);
          read_only = 0;
        end
        9: begin
          rd = 0;
          read_only = 0;
          if (write && ((data[NUM_CH-1:0] & m_held) != 0)) err = 1;
        end
        10: rd = ALL_CH & ~32'(m_held);
        11: rd = 32'(active);
        12: begin
          rd = {16'd0, m_pre};
          read_only = 0;
        end
        13: begin
          rd = {16'd0, m_det};
          read_only = 0;
        end
        14: begin
          rd = {16'd0, m_conf};
          read_only = 0;
        end
        16, 17, 18, 19, 20, 21, 22, 23: rd = m_cnt[word-16];
        default: mapped = 0;
      endcase
    end else if (addr < 16'h0800) begin
      ch = int'(addr[9:5]);
      reg_index = int'(addr[4:2]);
      if (ch < NUM_CH) begin
        mapped = 1;
        read_only = 1;
        case (reg_index)
          0: begin
            rd = m_sh_cfg[ch];
            read_only = 0;
            if (write && !cfg_legal(data)) err = 1;
          end
          1: begin
            rd = m_sh_sync[ch];
            read_only = 0;
          end
          2: rd = m_cur_cfg[ch];
          3: rd = m_cur_sync[ch];
          4: rd = {8'd0, m_prev_ep[ch], 6'd0, m_eff[ch], m_held[ch], m_cur_ep[ch]};
          5: rd = m_cf[ch];
          6: rd = m_prev_cfg[ch];
          default: rd = m_prev_sync[ch];
        endcase
      end
    end else if (addr >= 16'h1000 && addr < 16'h2000) begin
      if (int'(addr[11:2]) < COEFS) begin
        mapped = 1;
        if (write && busy) err = 1;
      end
    end
    if (!mapped || addr[1:0] != 0) err = 1;
    if (write && (strb != 4'hF || read_only)) err = 1;
    if (write || err) rd = 0;
  endfunction

  // Apply an accepted write to the model
  task automatic m_write(input bit [15:0] addr, input bit [31:0] data, input bit [31:0] frame,
                         inout bit [7:0] clear);
    int ch;
    if (addr < 16'h0400) begin
      case (addr)
        A_CTRL: begin
          m_enable = data[0];
          m_bypass = data[1];
          m_shift  = data[7:4];
        end
        A_IRQ_STATUS: clear = data[7:0];
        A_IRQ_ENABLE: m_ien = data[7:0];
        A_SWAP: m_swap_req = data[0];
        A_CH_ENABLE: m_ch_en = data[NUM_CH-1:0];
        A_COMMIT: begin
          if (data[NUM_CH-1:0] != 0) m_cnt[6]++;
          for (int c = 0; c < NUM_CH; c++) begin
            if (data[c]) begin
              m_prev_cfg[c] = m_cur_cfg[c];
              m_prev_sync[c] = m_cur_sync[c];
              m_prev_ep[c] = m_cur_ep[c];
              m_cur_cfg[c] = m_sh_cfg[c];
              m_cur_sync[c] = m_sh_sync[c];
              m_cur_ep[c] = m_cur_ep[c] + 1;
              m_cf[c] = frame + 1;
              m_held[c] = 1;
            end
          end
        end
        A_PRE: m_pre = data[15:0];
        A_DET: m_det = data[15:0];
        A_CONF: m_conf = data[15:0];
        default: ;
      endcase
    end else if (addr < 16'h0800) begin
      ch = int'(addr[9:5]);
      if (addr[4:2] == 0) m_sh_cfg[ch] = data;
      if (addr[4:2] == 1) m_sh_sync[ch] = data;
    end else begin
      m_coef_v = 1;
      m_coef_a = 12'(addr[11:2]);
      m_coef_d = data[15:0];
    end
  endtask

  task automatic m_reset();
    m_pready = 0;
    m_armed = 0;
    m_exp_err = 0;
    m_enable = 0;
    m_bypass = 0;
    m_shift = 4'd10;
    m_ch_en = 0;
    m_eff = 0;
    m_disable = 0;
    m_held = 0;
    m_pre = PRE_RESET;
    m_det = DET_RESET;
    m_conf = CONF_RESET;
    m_ist = 0;
    m_ien = 0;
    m_irq = 0;
    m_swap_req = 0;
    m_busy_d = 0;
    m_coef_v = 0;
    m_snap_cfg = 0;
    m_snap_ep = 0;
    m_snap_seen = 0;
    for (int i = 0; i < 8; i++) m_cnt[i] = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      m_sh_cfg[c] = CFG_RESET;
      m_sh_sync[c] = SYNC_RESET;
      m_cur_cfg[c] = CFG_RESET;
      m_cur_sync[c] = SYNC_RESET;
      m_prev_cfg[c] = CFG_RESET;
      m_prev_sync[c] = SYNC_RESET;
      m_cur_ep[c] = 0;
      m_prev_ep[c] = 0;
      m_cf[c] = 0;
    end
  endtask

  // Step the model on every edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_reset();
    end else begin
      bit busy, done, fire;
      bit [7:0] clear, ev;
      bit [NUM_CH-1:0] eff_next;
      bit [31:0] frame;
      int ch;
      frame = chz_frame_newest;
      ev = events;

      // Snapshot from the banks before this edge
      if (ctx_snap_req) begin
        ch = int'(ctx_snap_ch);
        if (!m_held[ch] || !(($signed(ctx_snap_frame - m_cf[ch])) < 0)) begin
          m_snap_cfg = {m_cur_sync[ch], m_cur_cfg[ch]};
          m_snap_ep  = m_cur_ep[ch];
        end else begin
          m_snap_cfg = {m_prev_sync[ch], m_prev_cfg[ch]};
          m_snap_ep  = m_prev_ep[ch];
        end
        m_snap_seen = 1;
      end

      // Decode a new transfer against the state before this edge
      busy = m_swap_req | chz_swap_pending;
      if (bus.psel && (!bus.penable || !m_pready)) begin
        m_decode(bus.pwrite, bus.paddr, bus.pwdata, bus.pstrb, busy, frame, chz_swap_cnt,
                 ctx_active_cnt, m_exp_rdata, m_exp_err);
        m_op_write = bus.pwrite;
        m_op_addr = bus.paddr;
        m_op_data = bus.pwdata;
        m_armed = 1;
      end

      // Swap state
      done = m_busy_d & ~busy;
      m_busy_d = busy;
      ev[4] = done;
      m_swap_req = 0;
      m_coef_v = 0;

      // Age the commit frames
      for (int c = 0; c < NUM_CH; c++) begin
        if (m_held[c] && $signed(frame - m_cf[c]) >= HOLD) m_held[c] = 0;
      end

      // Complete the transfer in its access phase
      clear = 0;
      fire  = bus.psel && bus.penable && m_pready && m_armed;
      if (fire) begin
        tally::check(bus.prdata === m_exp_rdata || m_op_write, $sformatf(
                     "read 0x%04h gave 0x%08h, model 0x%08h", m_op_addr, bus.prdata, m_exp_rdata));
        tally::check(bus.pslverr === m_exp_err, $sformatf(
                     "%s 0x%04h data 0x%08h pslverr %b, model %b",
                     m_op_write ? "write" : "read",
                     m_op_addr,
                     m_op_data,
                     bus.pslverr,
                     m_exp_err
                     ));
        if (m_op_write && !m_exp_err) m_write(m_op_addr, m_op_data, frame, clear);
        m_armed = 0;
      end

      m_pready = 1;

      // Count events, a new event beats a clear
      if (ev[EV_CONFIRM]) m_cnt[0]++;
      if (ev[EV_DROP]) m_cnt[1]++;
      if (ev[EV_DUP]) m_cnt[2]++;
      if (ev[EV_TRUNC]) m_cnt[3]++;
      if (ev[EV_RECORD]) m_cnt[4]++;
      if (ev[EV_OVERRUN]) m_cnt[5]++;
      if (ev[EV_ABORT]) m_cnt[7]++;
      m_ist = (m_ist & ~clear) | ev;
      m_irq = |(m_ist & m_ien);

      // Enables and disable pulses
      eff_next = m_ch_en & {NUM_CH{m_enable}};
      m_disable = m_eff & ~eff_next;
      m_eff = eff_next;
    end
  end

  // Compare the outputs in every cycle
  always @(negedge clk) begin
    tally::cycles++;
    if (tally::cycles > WATCHDOG) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", tally::passed, tally::failed + 1);
      $fatal(1, "watchdog");
    end
    if (rst_n) begin
      tally::check(bus.pready === m_pready, "pready");
      tally::check(irq === m_irq, $sformatf("irq %b, model %b", irq, m_irq));
      tally::check(reg_ch_enable === m_eff, $sformatf("ch_enable %h, model %h", reg_ch_enable, m_eff
                   ));
      tally::check(reg_ch_disable === m_disable, $sformatf(
                   "ch_disable %h, model %h", reg_ch_disable, m_disable));
      tally::check({reg_dc_bypass, reg_dc_shift} === {m_bypass, m_shift}, "dc controls");
      tally::check(
          {reg_acq_pre_thresh, reg_acq_det_thresh, reg_acq_conf_thresh} === {m_pre, m_det, m_conf},
          "thresholds");
      tally::check(reg_swap_req === m_swap_req, "swap request");
      tally::check(reg_coef_wr_valid === m_coef_v, "coefficient write valid");
      if (m_coef_v)
        tally::check({reg_coef_wr_addr, reg_coef_wr_data} === {m_coef_a, m_coef_d}, $sformatf(
                     "coefficient %0d = %h, model %0d = %h",
                     reg_coef_wr_addr,
                     reg_coef_wr_data,
                     m_coef_a,
                     m_coef_d
                     ));
      if (m_snap_seen)
        tally::check({reg_snap_cfg, reg_snap_epoch} === {m_snap_cfg, m_snap_ep}, $sformatf(
                     "snapshot %h epoch %0d, model %h epoch %0d",
                     reg_snap_cfg,
                     reg_snap_epoch,
                     m_snap_cfg,
                     m_snap_ep
                     ));
    end else begin
      tally::check(bus.pready === 1'b0 && irq === 1'b0, "pready and irq low in reset");
    end
  end

  function automatic bit [15:0] ch_addr(int ch, int offset);
    return A_CH + 16'(ch * 32 + offset);
  endfunction

  task automatic do_reset(int n);
    #0.7 rst_n = 1'b0;
    repeat (n) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Commit with a snapshot request on the edge that applies it
  task automatic commit_with_snapshot(input bit [31:0] set, input int ch, input bit [31:0] frame);
    bit [31:0] rdata;
    bit err;
    int waits;
    host.setup(1'b1, A_COMMIT, set, 4'hF);
    force_snapshot(ch, frame);
    host.complete(rdata, err, waits);
    tally::check(!err, "commit with a snapshot on the same edge");
  endtask

  // Request one snapshot, sampled on the next rising edge
  task automatic force_snapshot(input int ch, input bit [31:0] frame);
    snap_percent = 0;
    snap_force_ch = ch;
    snap_force_frame = frame;
    snap_force = 1'b1;
  endtask

  // Read the hold state back to back while the hold ends, with slow frames so
  // that the model sees every frame of the boundary.
  task automatic poll_hold_end(input int ch, input bit [31:0] commit_frame);
    int saved_period;
    bit [31:0] ready;
    saved_period = frame_period;
    wait_frame(commit_frame + HOLD - 3);
    frame_period = 5;
    host.rd(A_COMMIT_READY, ready);
    tally::check(!ready[ch], $sformatf("channel %0d still held before the hold ends", ch));
    repeat (24) begin
      host.rd(A_COMMIT_READY, ready);
      host.rd(ch_addr(ch, 16), ready);
    end
    host.rd(A_COMMIT_READY, ready);
    tally::check(ready[ch], $sformatf("channel %0d ready after the hold", ch));
    frame_period = saved_period;
  endtask

  // Accesses with their expected response
  typedef struct {
    bit write;
    bit [15:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    bit want;
    string what;
  } access_case_t;

  access_case_t cases[$];

  function automatic void add_case(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb,
                                   bit want, string what);
    access_case_t entry;
    entry.write = write;
    entry.addr  = addr;
    entry.data  = data;
    entry.strb  = write ? strb : 4'h0;
    entry.want  = want;
    entry.what  = what;
    cases.push_back(entry);
  endfunction

  // List every refusal case, with the accepted values at each edge of a range
  function automatic void refusal_cases();
    cases.delete();
    add_case(0, 16'h0001, 0, 0, 1, "unaligned read");
    add_case(1, 16'h0402, 0, 4'hF, 1, "unaligned write");
    add_case(1, 16'h1003, 0, 4'hF, 1, "unaligned coefficient write");
    add_case(0, 16'h003C, 0, 0, 1, "hole at 0x3C");
    add_case(0, 16'h0060, 0, 0, 1, "hole at 0x60");
    add_case(0, 16'h03FC, 0, 0, 1, "hole at 0x3FC");
    add_case(0, 16'h0800, 0, 0, 1, "above the channel blocks");
    add_case(0, A_CH + 16'(NUM_CH * 32), 0, 0, 1, "first channel block past NUM_CH");
    add_case(1, A_CH + 16'(NUM_CH * 32 - 28), 1, 4'hF, 0, "last channel sync");
    add_case(1, A_COEF + 16'(COEFS * 4 - 4), 7, 4'hF, 0, "last coefficient");
    add_case(1, A_COEF + 16'(COEFS * 4), 7, 4'hF, 1, "coefficient past the bank");
    add_case(0, A_COEF + 16'(COEFS * 4), 0, 0, 1, "coefficient read past the bank");
    add_case(0, 16'h1FFC, 0, 0, 1, "top of the coefficient window");
    add_case(0, 16'h2000, 0, 0, 1, "0x2000");
    add_case(1, 16'hFFFC, 0, 4'hF, 1, "0xFFFC");
    add_case(1, A_PRE, 32'h1111, 4'b0111, 1, "partial strobe");
    add_case(1, A_PRE, 32'h1111, 4'b1000, 1, "single strobe");
    add_case(1, A_PRE, 32'h1111, 4'b0000, 1, "empty strobe");
    foreach (A_RO_LIST[i]) add_case(1, A_RO_LIST[i], $urandom, 4'hF, 1, "read-only register");
    for (int r = 2; r < 8; r++) begin
      add_case(1, ch_addr(NUM_CH - 1, r * 4), $urandom, 4'hF, 1, "per-channel read-only");
    end
    for (int shift = 0; shift < 4; shift++) begin
      add_case(1, A_CTRL, 32'(shift << 4), 4'hF, 1, $sformatf("DC_SHIFT %0d", shift));
    end
    add_case(1, A_CTRL, 32'h40, 4'hF, 0, "DC_SHIFT 4");
    add_case(1, A_CTRL, 32'hF0, 4'hF, 0, "DC_SHIFT 15");
    foreach (CFG_RESERVED[i]) begin
      add_case(1, ch_addr(2, 0), CFG_RESET | (32'd1 << CFG_RESERVED[i]), 4'hF, 1, $sformatf(
               "reserved cfg bit %0d", CFG_RESERVED[i]));
    end
    add_case(1, ch_addr(2, 0), cfg_with(31, 256), 4'hF, 1, "PS 31");
    add_case(1, ch_addr(2, 0), cfg_with(32, 256), 4'hF, 0, "PS 32");
    add_case(1, ch_addr(2, 0), cfg_with(MAX_PILOT_SPACING, 256), 4'hF, 0, "PS max");
    add_case(1, ch_addr(2, 0), cfg_with(MAX_PILOT_SPACING + 1, 256), 4'hF, 1, "PS max + 1");
    add_case(1, ch_addr(2, 0), cfg_with(64, 0), 4'hF, 1, "payload 0");
    add_case(1, ch_addr(2, 0), cfg_with(64, 1), 4'hF, 0, "payload 1");
    add_case(1, ch_addr(2, 0), cfg_with(64, MAX_PAYLOAD + 1), 4'hF, 1, "payload max + 1");
    add_case(1, ch_addr(2, 0), cfg_with(64, MAX_PAYLOAD), 4'hF, 0, "payload max");
  endfunction

  // Build the list outside the timed sequence to keep the coroutines small
  initial refusal_cases();

  // Wait for the next frame count
  task automatic wait_frame(input bit [31:0] target);
    while (chz_frame_newest != target) @(posedge clk);
  endtask

  task automatic snapshot_check(input int ch, input bit [31:0] frame, input bit want_current,
                                input string what);
    bit [63:0] want;
    want = want_current ? {m_cur_sync[ch], m_cur_cfg[ch]} : {m_prev_sync[ch], m_prev_cfg[ch]};
    @(posedge clk);
    force_snapshot(ch, frame);
    @(posedge clk);
    @(negedge clk);
    tally::check(reg_snap_cfg == want, $sformatf(
                 "%s: snapshot %h, expected %h", what, reg_snap_cfg, want));
  endtask

  function automatic bit [31:0] random_cfg();
    bit [31:0] v;
    v = 0;
    v[1:0] = 2'($urandom);
    v[4:2] = 3'($urandom);
    v[17:8] = 10'($urandom_range(32, MAX_PILOT_SPACING));
    v[31:20] = 12'($urandom_range(1, MAX_PAYLOAD));
    return v;
  endfunction

  // Random transfer, mostly to mapped addresses
  task automatic random_transfer();
    bit [15:0] addr;
    bit [31:0] data, rdata;
    bit [3:0] strb;
    bit write, err;
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 35) addr = 16'($urandom_range(0, 23) * 4);
    else if (pick < 75) addr = A_CH + 16'($urandom_range(0, 32 * 8 - 1) * 4);
    else if (pick < 90) addr = A_COEF + 16'($urandom_range(0, 1023) * 4);
    else addr = 16'($urandom);
    write = $urandom_range(0, 1);
    data  = $urandom;
    if (addr == A_CTRL) data[7:4] = 4'($urandom_range(2, 15));
    if (addr == A_COMMIT) data = $urandom_range(0, 3) == 0 ? 0 : (32'd1 << $urandom_range(0, 31));
    if (addr == A_CH_ENABLE && $urandom_range(0, 1)) data = $urandom;
    if (addr >= A_CH && addr < 16'h0800 && addr[4:2] == 0 && $urandom_range(0, 3) != 0)
      data = random_cfg();
    strb = ($urandom_range(0, 9) == 0) ? 4'($urandom) : 4'hF;
    host.access(write, addr, data, strb, rdata, err);
    if ($urandom_range(0, 3) == 0) host.idle($urandom_range(1, 4));
  endtask

  bit [31:0] value;
  bit error;
  int waits;
  bit [31:0] frame_at;
  bit [31:0] disable_seen;

  always @(posedge clk) if (rst_n) disable_seen <= disable_seen | 32'(reg_ch_disable);

  int aged_channel;

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b1;
    bus.psel = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite = 1'b0;
    bus.paddr = 16'd0;
    bus.pwdata = 32'd0;
    bus.pstrb = 4'd0;
    bus.pprot = 3'd0;
    events = 8'd0;
    ctx_active_cnt = 7'd0;
    ctx_snap_req = 1'b0;
    ctx_snap_ch = 5'd0;
    ctx_snap_frame = 32'd0;
    bus.abort = 1'b0;
    host = new(bus);
    $display("plk_reg unit test, NUM_CH %0d, MAX_PILOT_SPACING %0d, seed %0d", NUM_CH,
             MAX_PILOT_SPACING, SEED);
    #1 rst_n = 1'b0;

    // Run each phase in its own fork so that Verilator builds it as a separate
    // coroutine, which keeps the C++ compile time down.
    fork
      begin
        // Access in the first cycle after reset
        $display("reset and first access");
        repeat (4) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        host.expect_read(A_ID, ID_VALUE, "ID in the first cycle after reset");

        // Transfer whose setup phase falls in reset
        #0.7 rst_n = 1'b0;
        host.idle(2);
        host.setup(1'b0, A_CTRL, 32'd0, 4'h0);
        fork
          begin
            @(negedge clk);
            rst_n = 1'b1;
          end
        join_none
        host.complete(value, error, waits);
        tally::check(value == 32'h0000_00A0 && !error && waits == 2, $sformatf(
                     "setup in reset: read 0x%08h after %0d edges", value, waits));
        host.idle(2);

      end
    join

    fork
      begin
        // Reset values of every register
        $display("reset values");
        host.expect_read(A_ID, ID_VALUE, "ID");
        host.expect_read(A_CTRL, 32'h0000_00A0, "CTRL");
        host.expect_read(A_FRAME, 32'hFFFF_FFFF, "FRAME");
        host.expect_read(A_COMMIT_READY, ALL_CH, "COMMIT_READY");
        host.expect_read(A_SWAP, 32'd0, "SWAP");
        host.expect_read(A_COMMIT, 32'd0, "COMMIT reads zero");
        host.expect_read(A_COEF, 32'd0, "coefficient window reads zero");
        for (int a = 0; a < 24; a++) begin
          if (a != 15) begin
            bit [31:0] unused;
            host.rd(16'(a * 4), unused);
          end
        end
        for (int c = 0; c < NUM_CH; c++) begin
          host.expect_read(ch_addr(c, 0), CFG_RESET, "SHADOW_CFG");
          host.expect_read(ch_addr(c, 4), SYNC_RESET, "SHADOW_SYNC");
          for (int r = 2; r < 8; r++) begin
            bit [31:0] unused;
            host.rd(ch_addr(c, r * 4), unused);
          end
        end

      end
    join

    fork
      begin
        // Read and write access
        $display("read and write access");
        host.wr(A_CTRL, 32'h0000_00F2);
        host.expect_read(A_CTRL, 32'h0000_00F2, "CTRL write");
        host.wr(A_CTRL, 32'hFFFF_FF41);
        host.expect_read(A_CTRL, 32'h0000_0041, "CTRL undefined bits");
        host.wr(A_CTRL, 32'h0000_00A0);
        host.wr(A_PRE, 32'hDEAD_1234);
        host.wr(A_DET, 32'h0000_5678);
        host.wr(A_CONF, 32'h0000_9ABC);
        host.expect_read(A_PRE, 32'h0000_1234, "ACQ_PRE_THRESH");
        host.expect_read(A_DET, 32'h0000_5678, "ACQ_DET_THRESH");
        host.expect_read(A_CONF, 32'h0000_9ABC, "ACQ_CONF_THRESH");
        host.wr(A_IRQ_ENABLE, 32'h0000_01A5);
        host.expect_read(A_IRQ_ENABLE, 32'h0000_00A5, "IRQ_ENABLE");
        host.wr(A_IRQ_ENABLE, 32'd0);
        host.wr(A_CH_ENABLE, 32'hFFFF_FFFF);
        host.expect_read(A_CH_ENABLE, NUM_CH == 32 ? 32'hFFFF_FFFF : 32'h0000_FFFF, "CH_ENABLE");
        host.wr(A_CH_ENABLE, 32'd0);
        for (int c = 0; c < NUM_CH; c++) begin
          value = random_cfg();
          host.wr(ch_addr(c, 0), value);
          host.expect_read(ch_addr(c, 0), value, "SHADOW_CFG write");
          value = $urandom;
          host.wr(ch_addr(c, 4), value);
          host.expect_read(ch_addr(c, 4), value, "SHADOW_SYNC write");
          host.expect_read(ch_addr(c, 8), CFG_RESET, "CUR_CFG unchanged by a shadow write");
        end

      end
    join

    fork
      begin
        // Every refusal
        $display("PSLVERR cases");
        foreach (cases[i])
        host.expect_err(cases[i].write, cases[i].addr, cases[i].data, cases[i].strb, cases[i].want,
                        cases[i].what);
        host.expect_read(A_PRE, 32'h0000_1234, "partial writes changed nothing");
        host.expect_read(A_CTRL, 32'h0000_00F0, "CTRL after refused writes");
        host.expect_read(ch_addr(2, 0), cfg_with(64, MAX_PAYLOAD), "SHADOW_CFG after refusals");
        host.wr(A_CTRL, 32'h0000_00A0);

        // Swap and coefficient refusals
        swap_delay_max = 6;
        host.expect_err(1, A_COEF + 16'd8, 32'h0001_2345, 4'hF, 0, "coefficient write while idle");
        host.expect_err(1, A_SWAP, 32'd0, 4'hF, 0, "SWAP write of zero");
        host.expect_err(1, A_SWAP, 32'd1, 4'hF, 0, "swap request");
        host.expect_err(1, A_COEF, 32'd1, 4'hF, 1, "coefficient write while pending");
        host.expect_err(1, A_SWAP, 32'd1, 4'hF, 1, "swap request while pending");
        host.expect_err(0, A_COEF, 0, 0, 0, "coefficient read while pending");
        while (chz_swap_pending) @(posedge clk);
        host.idle(2);
        host.expect_read(A_SWAP, 32'h0000_0100, "SWAP count after one swap");
        host.expect_err(1, A_COEF + 16'd4, 32'h0000_7FFF, 4'hF, 0,
                        "coefficient write after the swap");
        swap_delay_max = 20;

      end
    join

    fork
      begin
        // Commit, hold and age-out
        $display("commit, hold and age-out");
        frame_period = 1;
        host.idle(10);
        host.wr(ch_addr(3, 0), cfg_with(100, 300));
        host.wr(ch_addr(3, 4), 32'hCAFE_F00D);
        host.wr(ch_addr(5, 0), cfg_with(200, 5));
        frame_at = chz_frame_newest;
        host.wr(A_COMMIT, (32'd1 << 3) | (32'd1 << 5));
        host.expect_read(ch_addr(3, 8), cfg_with(100, 300), "CUR_CFG after commit");
        host.expect_read(ch_addr(3, 12), 32'hCAFE_F00D, "CUR_SYNC after commit");
        host.expect_read(ch_addr(5, 24), CFG_RESET, "PREV_CFG after commit");
        host.rd(ch_addr(3, 16), value);
        tally::check(value[7:0] == 1 && value[8] && value[23:16] == 0, $sformatf(
                     "CUR_STATE 0x%08h", value));
        host.rd(ch_addr(3, 20), value);
        tally::check(value - frame_at <= 3, $sformatf("commit frame %0d near %0d", value, frame_at
                     ));
        host.rd(A_COMMIT_READY, value);
        tally::check(!value[3] && !value[5] && value[0], $sformatf("COMMIT_READY 0x%08h", value));
        host.expect_err(1, A_COMMIT, 32'd1 << 5, 4'hF, 1, "commit to a held channel");
        host.expect_err(1, A_COMMIT, 32'd1 | (32'd1 << 3), 4'hF, 1, "commit naming a held channel");
        host.rd(ch_addr(0, 16), value);
        tally::check(value[7:0] == 0, "refused commit changed nothing");
        host.expect_err(1, A_COMMIT, 32'd0, 4'hF, 0, "empty commit");
        host.expect_read(A_CNT + 16'h18, 32'd1, "CNT_COMMIT");

        // Snapshot selection around the commit frame
        $display("snapshot selection");
        snap_percent = 0;
        host.rd(ch_addr(3, 20), frame_at);
        snapshot_check(3, frame_at - 1, 0, "preamble before the commit frame");
        snapshot_check(3, frame_at, 1, "preamble at the commit frame");
        snapshot_check(3, frame_at + 1, 1, "preamble after the commit frame");
        snapshot_check(3, frame_at + 32'h7FFF_FFFF, 1, "most of the frame space after");
        snapshot_check(3, frame_at - 32'h8000_0000, 0, "half the frame space away");
        snapshot_check(7, frame_at - 100, 1, "channel never committed");

        // Commit and snapshot request on the same edge
        host.wr(ch_addr(9, 0), cfg_with(48, 48));
        host.idle(1);
        commit_with_snapshot(32'd1 << 9, 9, frame_at + 32'd1000);
        @(negedge clk);
        tally::check(reg_snap_cfg[31:0] == CFG_RESET && reg_snap_epoch == 0, $sformatf(
                     "same-edge snapshot saw %h epoch %0d", reg_snap_cfg[31:0], reg_snap_epoch));
        snapshot_check(9, chz_frame_newest + 5, 1, "after the same-edge commit");

        // Second commit keeps the epochs apart
        aged_channel = 3;
        host.rd(ch_addr(3, 20), frame_at);
        poll_hold_end(3, frame_at);
        host.rd(A_COMMIT_READY, value);
        tally::check(value[3] && value[5], $sformatf("COMMIT_READY 0x%08h after the hold", value));
        snapshot_check(3, frame_at - 1, 1, "aged commit uses the current bank");
        host.wr(ch_addr(3, 0), cfg_with(64, 64));
        host.wr(A_COMMIT, 32'd1 << 3);
        host.rd(ch_addr(3, 16), value);
        tally::check(value[7:0] == 2 && value[23:16] == 1, $sformatf(
                     "epochs after second commit 0x%08h", value));
        host.rd(ch_addr(3, 20), frame_at);
        @(posedge clk);
        force_snapshot(3, frame_at - 1);
        @(posedge clk);
        @(negedge clk);
        tally::check(reg_snap_epoch == 1 && reg_snap_cfg[31:0] == cfg_with(100, 300), $sformatf(
                     "previous bank epoch %0d cfg %h", reg_snap_epoch, reg_snap_cfg[31:0]));
        frame_period = 0;

      end
    join

    fork
      begin
        // Channel disable pulses
        $display("channel enables and disable pulses");
        disable_seen = '0;
        host.wr(A_CH_ENABLE, 32'h0000_00FF);
        host.wr(A_CTRL, 32'h0000_00A1);
        host.wr(A_CH_ENABLE, 32'h0000_00F0);
        host.wr(A_CH_ENABLE, 32'h0000_0FF0);
        host.wr(A_CTRL, 32'h0000_00A0);
        host.wr(A_CH_ENABLE, 32'h0000_0000);
        host.wr(A_CTRL, 32'h0000_00A1);
        host.wr(A_CH_ENABLE, 32'hFFFF_FFFF);
        host.wr(A_CH_ENABLE, 32'h0000_0001);
        host.wr(A_CTRL, 32'h0000_00A0);
        host.idle(2);
        tally::check(disable_seen == ALL_CH, $sformatf("disable pulses seen %h", disable_seen));

      end
    join

    fork
      begin
        // Counters
        $display("counters");
        event_percent = 30;
        host.idle(2000);
        event_percent = 0;
        host.idle(2);
        for (int i = 0; i < 8; i++) begin
          host.rd(A_CNT + 16'(i * 4), value);
        end
        host.rd(A_ACTIVE, value);

      end
    join

    fork
      begin
        // Write-one-to-clear against a new event
        $display("interrupt status and collisions");
        host.wr(A_IRQ_STATUS, 32'hFF);
        host.expect_read(A_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");
        host.wr(A_IRQ_ENABLE, 32'h02);
        force_events = 8'h02;
        host.idle(3);
        tally::check(irq === 1'b1, "irq after an enabled event");
        w1c_with_event(8'h02, 8'h02);
        host.expect_read(A_IRQ_STATUS, 32'h02, "event wins over the clear");
        tally::check(irq === 1'b1, "irq stays with the event");
        w1c_with_event(8'h02, 8'h00);
        host.expect_read(A_IRQ_STATUS, 32'h00, "clear without an event");
        tally::check(irq === 1'b0, "irq falls after the clear");
        w1c_with_event(8'h01, 8'h80);
        host.expect_read(A_IRQ_STATUS, 32'h80, "event on another bit");
        tally::check(irq === 1'b0, "disabled bit keeps irq low");
        host.wr(A_IRQ_ENABLE, 32'h80);
        host.idle(1);
        tally::check(irq === 1'b1, "enable of a set bit raises irq");
        host.expect_read(A_STATUS, 32'h1, "STATUS shows irq");
        host.wr(A_IRQ_STATUS, 32'h80);
        host.wr(A_IRQ_ENABLE, 32'hFF);
        swap_delay_max = 3;
        host.wr(A_SWAP, 32'h1);
        host.idle(8);
        host.expect_read(A_IRQ_STATUS, 32'h10, "SWAP_DONE");
        host.wr(A_IRQ_STATUS, 32'hFF);

      end
    join

    fork
      begin
        // Random traffic against the model
        $display("random traffic");
        frame_period   = 2;
        event_percent  = 5;
        snap_percent   = 20;
        swap_delay_max = 40;
        for (int i = 0; i < 4000; i++) begin
          random_transfer();
          if (i % 1000 == 999)
            $display(
                "  %0d transfers, %0d passed, %0d failed", i + 1, tally::passed, tally::failed
            );
        end

      end
    join

    fork
      begin
        // Commit frames across the 32-bit wrap
        $display("frame index wrap");
        frame_period = 0;
        do_reset(3);
        host.idle(2);
        frame_jump_value = 32'hFFFF_FF00;
        frame_jump_req   = 1'b1;
        host.idle(3);
        frame_period = 1;
        host.wr(ch_addr(1, 0), cfg_with(40, 40));
        host.wr(A_COMMIT, 32'd2);
        host.rd(ch_addr(1, 20), frame_at);
        wait_frame(32'd20);
        snapshot_check(1, frame_at - 3, 0, "before the commit frame across the wrap");
        snapshot_check(1, 32'd10, 1, "after the wrap");
        poll_hold_end(1, frame_at);
        host.rd(A_COMMIT_READY, value);
        tally::check(value[1], "hold ends across the wrap");
        frame_period = 2;

      end
    join

    fork
      begin
        // Commit every channel in one write and let the holds end together
        $display("commit on every channel");
        frame_period = 0;
        do_reset(3);
        host.idle(2);
        frame_period = 1;
        host.rd(A_COMMIT_READY, value);
        tally::check(value[NUM_CH-1:0] == {NUM_CH{1'b1}}, $sformatf(
                     "COMMIT_READY 0x%08h after reset", value));
        host.wr(A_COMMIT, {{(32 - NUM_CH) {1'b0}}, {NUM_CH{1'b1}}});
        host.rd(A_COMMIT_READY, value);
        tally::check(value[NUM_CH-1:0] == 0, $sformatf(
                     "COMMIT_READY 0x%08h with every channel held", value));
        host.rd(ch_addr(0, 20), frame_at);
        host.rd(ch_addr(NUM_CH - 1, 20), value);
        tally::check(value == frame_at, $sformatf(
                     "commit frames %0d and %0d of one write", frame_at, value));
        poll_hold_end(0, frame_at);
        host.rd(A_COMMIT_READY, value);
        tally::check(value[NUM_CH-1:0] == {NUM_CH{1'b1}}, $sformatf(
                     "COMMIT_READY 0x%08h after the holds end", value));
        frame_period = 2;

      end
    join

    fork
      begin
        // Reset in the middle of traffic
        $display("reset under traffic");
        event_percent = 10;
        snap_percent  = 20;
        for (int round = 0; round < 6; round++) begin
          fork
            begin
              for (int i = 0; i < 200 && !bus.abort; i++) random_transfer();
            end
            begin
              host.idle($urandom_range(50, 600));
              #0.7 rst_n = 1'b0;
              bus.abort = 1'b1;
            end
          join
          host.park();
          host.idle($urandom_range(1, 4));
          bus.abort = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
          host.expect_read(A_CTRL, 32'h0000_00A0, "first access after a reset under traffic");
          host.expect_read(ch_addr(0, 8), CFG_RESET, "committed bank back to reset");
        end
        event_percent = 0;
        snap_percent  = 0;
        host.idle(20);

      end
    join

    $display("%0d passed, %0d failed", tally::passed, tally::failed);
    if (tally::failed != 0) $fatal(1, "plk_reg unit test failed");
    $finish;
  end

  function automatic bit [31:0] cfg_with(int ps, int payload);
    return CFG_RESET & 32'h0000_00FF | (32'(ps) << 8) | (32'(payload) << 20);
  endfunction

  // Clear IRQ_STATUS bits while an event arrives on the applying edge
  task automatic w1c_with_event(input bit [7:0] clear, input bit [7:0] event_bits);
    bit [31:0] rdata;
    bit err;
    int waits;
    host.setup(1'b1, A_IRQ_STATUS, 32'(clear), 4'hF);
    force_events = event_bits;
    host.complete(rdata, err, waits);
    host.idle(1);
  endtask

endmodule
