// APB host driver

class plk_apb_driver;
  virtual plk_apb_if vif;
  semaphore bus;
  int idle_max;

  // Frame being written when the last access completed
  int unsigned last_frame;
  int unsigned accesses;
  int unsigned dropped;

  function new(virtual plk_apb_if vif);
    this.vif = vif;
    bus = new(1);
    idle_max = 0;
    accesses = 0;
    dropped = 0;
  endfunction

  // Park the bus
  task init();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= 4'h0;
    vif.pprot <= 3'd0;
  endtask

  // Run one transfer and return read data and PSLVERR
  task access (input bit write, input bit [15:0] addr, input bit [31:0] wdata, input bit [3:0] strb,
               output bit [31:0] rdata, output bit err);

    // Insert random idle cycles between transfers
    if (idle_max > 0) repeat ($urandom_range(0, idle_max)) @(posedge vif.clk);
    bus.get(1);

    // Give up a transfer that would start in reset
    if (!vif.rst_n) begin
      rdata = 0;
      err   = 1;
      dropped++;
      bus.put(1);
      return;
    end

    // Setup phase
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : 32'($urandom);
    vif.pstrb <= write ? strb : 4'h0;
    vif.pprot <= 3'($urandom);
    @(posedge vif.clk);

    // Access phase, held until pready
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      if (!vif.rst_n) break;
    end while (!vif.pready);

    // A reset in the access phase drops the transfer
    if (!vif.rst_n) begin
      rdata = 0;
      err   = 1;
      dropped++;
    end else begin
      rdata = vif.prdata;
      err   = vif.pslverr;
    end
    last_frame = vif.frame_newest + 1;
    accesses++;

    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    bus.put(1);
  endtask

  task write(input bit [15:0] addr, input bit [31:0] data, output bit err);
    bit [31:0] unused;
    access (1'b1, addr, data, 4'hF, unused, err);
  endtask

  task read(input bit [15:0] addr, output bit [31:0] data, output bit err);
    access (1'b0, addr, 32'd0, 4'h0, data, err);
  endtask
endclass
