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

  // Probe nets of the contract between units. The gate-level netlist splits
  // them into bits at the top level, so it is probed at the unit ports.
`ifdef PLK_GATE_LEVEL
  `define PLK_NET(unit, net) u_dut.u_netlist.unit.net
  `define PLK_BITS(unit, net, msb, lsb) u_dut.u_netlist.unit.net[msb:lsb]
`else
  `define PLK_NET(unit, net) u_dut.net
  `define PLK_BITS(unit, net, msb, lsb) u_dut.net[msb:lsb]
`endif
  plk_probe_if probe_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  assign apb_if.frame_newest = `PLK_NET(u_chz, chz_frame_newest);
  assign apb_if.frame_any = `PLK_NET(u_chz, chz_frame_any);
  assign probe_if.frame_newest = `PLK_NET(u_chz, chz_frame_newest);
  assign probe_if.frame_any = `PLK_NET(u_chz, chz_frame_any);
  assign probe_if.conf_accept = `PLK_NET(u_acq, acq_conf_valid) & `PLK_NET(u_ctx, ctx_conf_ready);
  assign probe_if.conf_channel = 5'(`PLK_NET(u_acq, acq_conf_ch));
  assign probe_if.conf_tsync_frame = `PLK_NET(u_acq, acq_conf_tsync_frame);
  assign probe_if.conf_freq = `PLK_NET(u_acq, acq_conf_freq);
  assign probe_if.pil_update = `PLK_NET(u_pil, pil_upd_valid);
  assign probe_if.pil_update_id = 6'(`PLK_NET(u_pil, pil_upd_id));
  assign probe_if.overrun = `PLK_NET(u_in, in_ovr_evt);
  assign probe_if.context_free = `PLK_NET(u_out, out_free_valid);
  assign probe_if.snap_req = `PLK_NET(u_ctx, ctx_snap_req);
  assign probe_if.smp_pop = `PLK_NET(u_in, in_smp_valid) & `PLK_NET(u_chz, chz_smp_ready);
  assign probe_if.smp_ovr_cnt = `PLK_NET(u_in, in_smp_ovr_cnt);
  assign probe_if.swap_cnt = `PLK_NET(u_chz, chz_swap_cnt);
  assign probe_if.swap_frame = `PLK_NET(u_chz, chz_swap_frame);

  // Tokens carry their type in bits 1:0
  wire tok_accept = `PLK_NET(u_ctx, ctx_tok_valid) & `PLK_NET(u_chz, chz_tok_ready);
  wire [44:0] tok_low = `PLK_BITS(u_ctx, ctx_tok, 44, 0);
  wire [1:0] llr_tok_type = `PLK_BITS(u_llr, llr_tok, 1, 0);

  // START tokens carry the context in bits 7:2 and the channel in 12:8
  assign probe_if.start_accept = tok_accept & (tok_low[1:0] == 2'd1);
  assign probe_if.start_channel = tok_low[12:8];
  assign probe_if.start_id = tok_low[7:2];

  // DATA tokens carry their frame in bits 44:13
  assign probe_if.data_accept = tok_accept & (tok_low[1:0] == 2'd2);
  assign probe_if.data_frame = tok_low[44:13];
  assign probe_if.record_close = `PLK_NET(u_llr, llr_tok_valid) & (llr_tok_type == 2'd3);
  assign probe_if.free_id = 6'(`PLK_NET(u_out, out_free_id));
  assign probe_if.active_count = 8'(`PLK_NET(u_ctx, ctx_active_cnt));
  assign probe_if.drop = `PLK_NET(u_ctx, ctx_drop_evt);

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
    $display("tb: ended after %0d cycles", cycles);
    $finish;
  end

  // Stop a hung test
  longint unsigned cycles = 0;
  longint unsigned cycle_limit = 64'd4_000_000;
  initial void'($value$plusargs("cycles=%d", cycle_limit));

  // Report the cycle count every progress_cycles cycles, when given
  longint unsigned progress_cycles = 0;
  initial void'($value$plusargs("progress=%d", progress_cycles));

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (progress_cycles != 0 && cycles != 0 && cycles % progress_cycles == 0)
      $display("progress: %0d cycles, %0d input samples offered", cycles, in_if.offered);
    if (cycles == cycle_limit) begin
      $display("watchdog: no end after %0d cycles", cycles);
      $display("0 passed, 1 failed");
      $fatal(1, "watchdog expired");
    end
  end
endmodule
