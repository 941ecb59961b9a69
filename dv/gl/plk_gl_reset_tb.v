// Gate-level reset from unknown state

`timescale 1ns / 1ps

module plk_gl_reset_tb;

  localparam RESET_CYCLES = 16;
  localparam IDLE_CYCLES = 500;
  localparam ID_VALUE = 32'h504C4B52;
  localparam REG_ID = 16'h0000;
  localparam REG_STATUS = 16'h000C;

  reg clk;
  reg rst_n;
  reg [31:0] s_axis_tdata;
  reg s_axis_tvalid;
  reg [63:0] time_base;
  reg m_axis_tready;
  reg [15:0] paddr;
  reg psel;
  reg penable;
  reg pwrite;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;

  wire s_axis_tready;
  wire [63:0] m_axis_tdata;
  wire [7:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire m_axis_tvalid;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  integer errors;
  integer cycle;
  integer rise_edge;
  reg [31:0] read_data;

  plk_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .time_base(time_base),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // Clock at 333 MHz
  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  always @(posedge clk) time_base <= time_base + 64'd1;

  // Check one control output against its expected level
  task expect_level;
    input [8*16-1:0] name;
    input value;
    input expected;
    begin
      if (value !== expected) begin
        errors = errors + 1;
        if (errors <= 20)
          $display("FAIL cycle %0d: %0s is %b, expected %b", cycle, name, value, expected);
      end
    end
  endtask

  task check_outputs;
    input ready_level;
    begin
      expect_level("s_axis_tready", s_axis_tready, ready_level);
      expect_level("m_axis_tvalid", m_axis_tvalid, 1'b0);
      expect_level("pready", pready, ready_level);
      expect_level("pslverr", pslverr, 1'b0);
      expect_level("irq", irq, 1'b0);
    end
  endtask

  // Read one register, waiting for pready
  task apb_read;
    input [15:0] address;
    output [31:0] data;
    integer waits;
    begin
      paddr <= address;
      pwrite <= 1'b0;
      psel <= 1'b1;
      penable <= 1'b0;
      @(posedge clk);
      penable <= 1'b1;
      waits = 0;
      @(posedge clk);
      while (pready !== 1'b1 && waits < 64) begin
        waits = waits + 1;
        @(posedge clk);
      end
      data = prdata;
      if (pready !== 1'b1) begin
        errors = errors + 1;
        $display("FAIL: no pready for the read of 0x%04h", address);
      end
      if (pslverr !== 1'b0) begin
        errors = errors + 1;
        $display("FAIL: pslverr is %b on the read of 0x%04h", pslverr, address);
      end
      psel <= 1'b0;
      penable <= 1'b0;
      $display("gl-reset: read 0x%04h = 0x%08h after %0d wait cycles", address, data, waits);
      $fflush;
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    s_axis_tdata = 32'd0;
    s_axis_tvalid = 1'b0;
    time_base = 64'h0000_0123_4567_89ab;
    m_axis_tready = 1'b1;
    paddr = 16'd0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;

    // Assert reset with every flip-flop and RAM word still unknown
    rst_n = 1'bx;
    #0.5 rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    $display("gl-reset: rst_n asserted from unknown state");
    $fflush;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_outputs(1'b0);
    end

    // Release between edges and start a register read at once
    @(posedge clk);
    #1.0 rst_n = 1'b1;
    $display("gl-reset: rst_n released");
    $fflush;
    fork
      begin
        rise_edge = 0;
        repeat (3) begin
          @(posedge clk);
          rise_edge = rise_edge + 1;
          #0.1;
          cycle = cycle + 1;
          check_outputs(rise_edge == 3);
        end
      end
      apb_read(REG_ID, read_data);
    join
    if (read_data !== ID_VALUE) begin
      errors = errors + 1;
      $display("FAIL: ID reads 0x%08h, expected 0x%08h", read_data, ID_VALUE);
    end

    // Stay idle and keep every control output known
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      cycle = cycle + 1;
      check_outputs(1'b1);
      if (cycle % 100 == 0) begin
        $display("gl-reset: cycle %0d, %0d errors", cycle, errors);
        $fflush;
      end
    end
    apb_read(REG_STATUS, read_data);
    if (^read_data === 1'bx) begin
      errors = errors + 1;
      $display("FAIL: STATUS reads 0x%08h", read_data);
    end

    $display("gl-reset: %0d cycles checked, %0d errors", cycle, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
