// Symbol buffer banks and write queue

module plk_cpi_buf (
    clk,
    rst_n,
    wr_valid,
    wr_bank,
    wr_addr,
    wr_data,
    rd_valid,
    rd_bank,
    rd_addr,
    rd_data,
    queue_urgent
);

  parameter WIDTH = 48;
  parameter DEPTH = 16896;

  localparam AW = $clog2(DEPTH);
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_AW = 2;

  input clk;
  input rst_n;

  input wr_valid;
  input wr_bank;
  input [AW-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;

  input rd_valid;
  input rd_bank;
  input [AW-1:0] rd_addr;
  output [WIDTH-1:0] rd_data;

  output queue_urgent;

  // Write queue
  reg queue_bank[0:QUEUE_DEPTH-1];
  reg [AW-1:0] queue_addr[0:QUEUE_DEPTH-1];
  reg [WIDTH-1:0] queue_data[0:QUEUE_DEPTH-1];
  reg [QUEUE_AW-1:0] queue_head;
  reg [QUEUE_AW-1:0] queue_tail;
  reg [QUEUE_AW:0] queue_count;

  wire head_bank = queue_bank[queue_head];
  wire queue_issue = (queue_count != {(QUEUE_AW + 1) {1'b0}}) && !(rd_valid && (rd_bank == head_bank));

  // Hold off readout once a write has been passed over or two are waiting.
  // The queue then drains within three cycles whatever banks the reads use.
  reg queue_blocked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) queue_blocked <= 1'b0;
    else queue_blocked <= (queue_count != {(QUEUE_AW + 1) {1'b0}}) && !queue_issue;
  end

  assign queue_urgent = queue_blocked || (queue_count >= 3'd2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head  <= {QUEUE_AW{1'b0}};
      queue_tail  <= {QUEUE_AW{1'b0}};
      queue_count <= {(QUEUE_AW + 1) {1'b0}};
    end else begin
      if (wr_valid) queue_tail <= queue_tail + 1'b1;
      if (queue_issue) queue_head <= queue_head + 1'b1;
      if (wr_valid && !queue_issue) queue_count <= queue_count + 1'b1;
      else if (!wr_valid && queue_issue) queue_count <= queue_count - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      queue_bank[queue_tail] <= wr_bank;
      queue_addr[queue_tail] <= wr_addr;
      queue_data[queue_tail] <= wr_data;
    end
  end

  // Bank input registers
  reg [1:0] bank_en_q;
  reg [1:0] bank_we_q;
  reg [AW-1:0] bank_addr_q[0:1];
  reg [WIDTH-1:0] bank_wdata_q[0:1];
  reg read_bank_q;
  reg read_bank_q2;
  wire [WIDTH-1:0] bank_rdata[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_read = rd_valid && (rd_bank == b);
      wire bank_write = queue_issue && (head_bank == b);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_en_q[b] <= 1'b0;
          bank_we_q[b] <= 1'b0;
        end else begin
          bank_en_q[b] <= bank_read || bank_write;
          bank_we_q[b] <= !bank_read && bank_write;
        end
      end

      always @(posedge clk) begin
        bank_addr_q[b]  <= bank_read ? rd_addr : queue_addr[queue_head];
        bank_wdata_q[b] <= queue_data[queue_head];
      end

      plk_ram_sp #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en_q[b]),
          .we   (bank_we_q[b]),
          .addr (bank_addr_q[b]),
          .wdata(bank_wdata_q[b]),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // Select the bank of the read two cycles on
  always @(posedge clk) begin
    read_bank_q  <= rd_bank;
    read_bank_q2 <= read_bank_q;
  end

  assign rd_data = bank_rdata[read_bank_q2];

endmodule
