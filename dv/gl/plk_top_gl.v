// Gate-level plk_top wrapper

module plk_top (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    time_base,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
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
    irq
);

  parameter NUM_CH = 16;
  parameter NUM_CTX = 8;
  parameter ACQ_N = 256;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 128;
  parameter MAX_PAYLOAD = 2048;

  input clk;
  input rst_n;
  input [31:0] s_axis_tdata;
  input s_axis_tvalid;
  output s_axis_tready;
  input [63:0] time_base;
  output [63:0] m_axis_tdata;
  output [7:0] m_axis_tkeep;
  output m_axis_tlast;
  output m_axis_tvalid;
  input m_axis_tready;
  input [15:0] paddr;
  input psel;
  input penable;
  input pwrite;
  input [31:0] pwdata;
  input [3:0] pstrb;
  input [2:0] pprot;
  output [31:0] prdata;
  output pready;
  output pslverr;
  output irq;

  // Refuse a testbench built for other parameters than the netlist's
  initial begin
    if (NUM_CH != 16 || NUM_CTX != 8 || ACQ_N != 256 || CHIRP_N != 512 ||
        MAX_PILOT_SPACING != 128 || MAX_PAYLOAD != 2048) begin
      $display("FAIL: the netlist is the fast build, not NUM_CH %0d NUM_CTX %0d ACQ_N %0d",
               NUM_CH, NUM_CTX, ACQ_N);
      $finish;
    end
  end

  plk_top_netlist u_netlist (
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

endmodule
