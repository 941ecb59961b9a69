// Top-level testbench

`timescale 1ns / 1ps

module plk_tb_top;
  import plk_tb_pkg::*;

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  logic clk;
  logic rst_n;
  logic [63:0] time_base;

  plk_rst_if rst_if (.clk(clk));
  assign rst_n = rst_if.rst_n;

  plk_in_if in_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  plk_out_if out_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  plk_apb_if apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Generate the 333 MHz clock
  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  // Run the free-running time base from a random start
  initial time_base = {$urandom, $urandom};
  always @(posedge clk) time_base <= time_base + 64'd1;
  assign in_if.time_base = time_base;

  plk_top #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(in_if.tdata),
      .s_axis_tvalid(in_if.tvalid),
      .s_axis_tready(in_if.tready),
      .time_base(time_base),
      .m_axis_tdata(out_if.tdata),
      .m_axis_tkeep(out_if.tkeep),
      .m_axis_tlast(out_if.tlast),
      .m_axis_tvalid(out_if.tvalid),
      .m_axis_tready(out_if.tready),
      .paddr(apb_if.paddr),
      .psel(apb_if.psel),
      .penable(apb_if.penable),
      .pwrite(apb_if.pwrite),
      .pwdata(apb_if.pwdata),
      .pstrb(apb_if.pstrb),
      .pprot(apb_if.pprot),
      .prdata(apb_if.prdata),
      .pready(apb_if.pready),
      .pslverr(apb_if.pslverr),
      .irq(apb_if.irq)
  );

  // Probe nets of the contract between units
  plk_probe_if probe_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  assign apb_if.frame_newest = u_dut.chz_frame_newest;
  assign apb_if.frame_any = u_dut.chz_frame_any;
  assign probe_if.frame_newest = u_dut.chz_frame_newest;
  assign probe_if.frame_any = u_dut.chz_frame_any;
  assign probe_if.conf_accept = u_dut.acq_conf_valid & u_dut.ctx_conf_ready;
  assign probe_if.conf_channel = 5'(u_dut.acq_conf_ch);
  assign probe_if.conf_tsync_frame = u_dut.acq_conf_tsync_frame;
  assign probe_if.conf_freq = u_dut.acq_conf_freq;
  assign probe_if.pil_update = u_dut.pil_upd_valid;
  assign probe_if.pil_update_id = 6'(u_dut.pil_upd_id);
  assign probe_if.overrun = u_dut.in_ovr_evt;
  assign probe_if.context_free = u_dut.out_free_valid;
  assign probe_if.snap_req = u_dut.ctx_snap_req;
  assign probe_if.smp_pop = u_dut.in_smp_valid & u_dut.chz_smp_ready;
  assign probe_if.smp_ovr_cnt = u_dut.in_smp_ovr_cnt;
  assign probe_if.swap_cnt = u_dut.chz_swap_cnt;
  assign probe_if.swap_frame = u_dut.chz_swap_frame;

  // START tokens carry type in bits 1:0, context in 7:2 and channel in 12:8
  assign probe_if.start_accept = u_dut.ctx_tok_valid & u_dut.chz_tok_ready & (u_dut.ctx_tok[1:0] == 2'd1);
  assign probe_if.start_channel = u_dut.ctx_tok[12:8];
  assign probe_if.start_id = u_dut.ctx_tok[7:2];

  // DATA tokens carry their frame in bits 44:13
  assign probe_if.data_accept = u_dut.ctx_tok_valid & u_dut.chz_tok_ready & (u_dut.ctx_tok[1:0] == 2'd2);
  assign probe_if.data_frame = u_dut.ctx_tok[44:13];
  assign probe_if.record_close = u_dut.llr_tok_valid & (u_dut.llr_tok[1:0] == 2'd3);
  assign probe_if.free_id = 6'(u_dut.out_free_id);
  assign probe_if.active_count = 8'(u_dut.ctx_active_cnt);
  assign probe_if.drop = u_dut.ctx_drop_evt;

  // Run the selected test
  initial begin
    plk_tb_cfg cfg;
    plk_env env;
    // Give rst_n a falling edge so that asynchronous resets act at once
    rst_if.rst_n = 1'b1;
    #0.5;
    rst_if.rst_n = 1'b0;
    cfg = new(NUM_CH, NUM_CTX, ACQ_N, MAX_PILOT_SPACING, MAX_PAYLOAD);
    cfg.read_plusargs();
    env = new(cfg, rst_if, in_if, out_if, apb_if, probe_if);
    run_test(env);
    $finish;
  end

  // Stop a hung test
  longint unsigned cycles = 0;
  longint unsigned cycle_limit = 64'd4_000_000;
  initial void'($value$plusargs("cycles=%d", cycle_limit));
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == cycle_limit) begin
      $display("watchdog: no end after %0d cycles", cycles);
      $display("0 passed, 1 failed");
      $fatal(1, "watchdog expired");
    end
  end
endmodule
