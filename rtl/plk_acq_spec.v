// Acquisition spectrum buffer and scans

module plk_acq_spec (
    clk,
    rst_n,
    fft_en,
    fft_data,
    fft_index,
    fft_tag,
    bank_claim,
    bank_busy,
    bank_ready,
    last_written,
    scan_start,
    scan_bank,
    scan_ku,
    scan_kd,
    scan_done,
    scan_mu,
    scan_kp,
    scan_cu,
    scan_kq,
    scan_cd,
    scan_group_k,
    scan_group_cell,
    scan_up_pow,
    scan_up_cell,
    scan_up_z,
    scan_up_y,
    scan_dn_pow,
    scan_up_outer,
    scan_dn_outer
);

  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  // The shared headers define more constants than one unit uses
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = 18;
  localparam KW = ACQ_AW - 1;
  localparam PW = 36;
  localparam CW = 38;
  localparam ZW = 19;
  localparam NW = PW + ACQ_AW;
  localparam [KW-1:0] LAST_WORD = {KW{1'b1}};
  localparam GROUPS = 16;
  localparam GW = KW - 4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_WRAP = 3'd3;
  localparam [2:0] ST_TAIL = 3'd4;
  localparam [2:0] ST_FINISH = 3'd7;

  input clk;
  input rst_n;
  input fft_en;
  input [2*DW-1:0] fft_data;
  input [ACQ_AW-1:0] fft_index;
  input [2:0] fft_tag;
  input [1:0] bank_claim;
  output reg [1:0] bank_busy;
  output reg [1:0] bank_ready;
  output reg last_written;
  input scan_start;
  input scan_bank;
  input [2*KW-1:0] scan_ku;
  input [2*KW-1:0] scan_kd;
  output reg scan_done;
  output reg [PW-1:0] scan_mu;
  output reg [KW-1:0] scan_kp;
  output reg [CW-1:0] scan_cu;
  output reg [KW-1:0] scan_kq;
  output reg [CW-1:0] scan_cd;
  output [GROUPS*KW-1:0] scan_group_k;
  output [GROUPS*CW-1:0] scan_group_cell;
  output [8*PW-1:0] scan_up_pow;
  output [2*CW-1:0] scan_up_cell;
  output [8*ZW-1:0] scan_up_z;
  output [8*ZW-1:0] scan_up_y;
  output [8*PW-1:0] scan_dn_pow;
  output [4*(PW+1)-1:0] scan_up_outer;
  output [4*(PW+1)-1:0] scan_dn_outer;

  // Writer
  reg [2*DW-1:0] low_word;
  wire write_hi = fft_en & fft_tag[2] & fft_index[0];
  wire [KW-1:0] write_bin;
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < KW; bit_index = bit_index + 1) begin : g_reverse
      assign write_bin[bit_index] = fft_index[ACQ_AW-1-bit_index];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_word <= {2 * DW{1'b0}};
      last_written <= 1'b0;
      bank_ready <= 2'b00;
    end else begin
      if (fft_en && fft_tag[2] && !fft_index[0]) low_word <= fft_data;
      last_written <= write_hi & fft_tag[1] & (&fft_index);
      if (write_hi && fft_tag[1] && (&fft_index)) bank_ready[fft_tag[0]] <= 1'b1;
      if (scan_done) bank_ready[scan_bank] <= 1'b0;
    end
  end

  // Scan sequencer
  reg [NW-1:0] noise_sum;
  reg [PW:0] word_first;
  reg [PW:0] word_prev;
  reg [PW-1:0] first_lo;
  reg [PW-1:0] first_hi;
  reg [4*DW-1:0] first_x;
  reg cell_valid;
  reg [KW-1:0] cell_k;
  reg [CW-1:0] cell_value;
  reg [KW-1:0] peak_k;
  reg [CW-1:0] peak_value;
  reg [2:0] state;
  reg down;
  reg [KW-1:0] addr;
  reg [2:0] drain;
  wire [ACQ_AW:0] raddr = {scan_bank, down, addr};
  wire [4*DW-1:0] rdata;

  plk_ram_1r1w #(
      .WIDTH(4 * DW),
      .DEPTH(2 * ACQ_N)
  ) u_spectrum (
      .clk  (clk),
      .wen  (write_hi),
      .waddr({fft_tag[0], fft_tag[1], write_bin}),
      .wdata({fft_data, low_word}),
      .ren  (state == ST_READ),
      .raddr(raddr),
      .rdata(rdata)
  );

  reg valid_s1;
  reg [KW-1:0] k_s1;
  reg valid_s2;
  reg [KW-1:0] k_s2;
  reg [4*DW-1:0] x_s2;
  reg valid_s3;
  reg [KW-1:0] k_s3;
  reg [4*DW-1:0] x_s3;
  reg [PW-1:0] lo_ii_s3;
  reg [PW-1:0] lo_qq_s3;
  reg [PW-1:0] hi_ii_s3;
  reg [PW-1:0] hi_qq_s3;
  reg valid_s4;
  reg [KW-1:0] k_s4;
  reg [4*DW-1:0] x_s4;
  reg [PW-1:0] p_lo_s4;
  reg [PW-1:0] p_hi_s4;
  wire [PW:0] word_s4 = {1'b0, p_lo_s4} + {1'b0, p_hi_s4};

  wire signed [DW-1:0] lo_i_s2 = x_s2[DW-1:0];
  wire signed [DW-1:0] lo_q_s2 = x_s2[2*DW-1:DW];
  wire signed [DW-1:0] hi_i_s2 = x_s2[3*DW-1:2*DW];
  wire signed [DW-1:0] hi_q_s2 = x_s2[4*DW-1:3*DW];
  wire signed [2*DW-1:0] lo_ii_full = lo_i_s2 * lo_i_s2;
  wire signed [2*DW-1:0] lo_qq_full = lo_q_s2 * lo_q_s2;
  wire signed [2*DW-1:0] hi_ii_full = hi_i_s2 * hi_i_s2;
  wire signed [2*DW-1:0] hi_qq_full = hi_q_s2 * hi_q_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      down <= 1'b0;
      addr <= {KW{1'b0}};
      drain <= 3'd0;
      scan_done <= 1'b0;
      bank_busy <= 2'b00;
    end else begin
      scan_done <= 1'b0;
      bank_busy <= bank_busy | bank_claim;
      case (state)
        ST_IDLE: begin
          if (scan_start) begin
            state <= ST_READ;
            down  <= 1'b0;
            addr  <= {KW{1'b0}};
          end
        end
        ST_READ: begin
          addr <= addr + 1'b1;
          if (addr == LAST_WORD) begin
            state <= ST_DRAIN;
            drain <= 3'd0;
          end
        end
        ST_DRAIN: begin
          drain <= drain + 1'b1;
          if (drain == 3'd5) state <= ST_WRAP;
        end
        ST_WRAP: begin
          drain <= 3'd0;
          if (down) begin
            state <= ST_TAIL;
          end else begin
            state <= ST_READ;
            down  <= 1'b1;
          end
        end
        ST_TAIL: begin
          // Wait for the last cell to reach the peak register
          drain <= drain + 1'b1;
          if (drain == 3'd1) state <= ST_FINISH;
        end
        default: begin
          state <= ST_IDLE;
          scan_done <= 1'b1;
          bank_busy[scan_bank] <= 1'b0;
        end
      endcase
    end
  end

  // Power pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      k_s1 <= {KW{1'b0}};
      valid_s2 <= 1'b0;
      k_s2 <= {KW{1'b0}};
      x_s2 <= {4 * DW{1'b0}};
      valid_s3 <= 1'b0;
      k_s3 <= {KW{1'b0}};
      x_s3 <= {4 * DW{1'b0}};
      lo_ii_s3 <= {PW{1'b0}};
      lo_qq_s3 <= {PW{1'b0}};
      hi_ii_s3 <= {PW{1'b0}};
      hi_qq_s3 <= {PW{1'b0}};
      valid_s4 <= 1'b0;
      k_s4 <= {KW{1'b0}};
      x_s4 <= {4 * DW{1'b0}};
      p_lo_s4 <= {PW{1'b0}};
      p_hi_s4 <= {PW{1'b0}};
    end else begin
      valid_s1 <= (state == ST_READ);
      k_s1 <= addr;
      valid_s2 <= valid_s1;
      k_s2 <= k_s1;
      x_s2 <= rdata;

      // Square
      valid_s3 <= valid_s2;
      k_s3 <= k_s2;
      x_s3 <= x_s2;
      lo_ii_s3 <= lo_ii_full[PW-1:0];
      lo_qq_s3 <= lo_qq_full[PW-1:0];
      hi_ii_s3 <= hi_ii_full[PW-1:0];
      hi_qq_s3 <= hi_qq_full[PW-1:0];

      // Add
      valid_s4 <= valid_s3;
      k_s4 <= k_s3;
      x_s4 <= x_s3;
      p_lo_s4 <= lo_ii_s3 + lo_qq_s3;
      p_hi_s4 <= hi_ii_s3 + hi_qq_s3;
    end
  end

  // Noise sum, cells and peak

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_sum <= {NW{1'b0}};
      word_first <= {(PW + 1) {1'b0}};
      word_prev <= {(PW + 1) {1'b0}};
      first_lo <= {PW{1'b0}};
      first_hi <= {PW{1'b0}};
      first_x <= {4 * DW{1'b0}};
      cell_valid <= 1'b0;
      cell_k <= {KW{1'b0}};
      cell_value <= {CW{1'b0}};
      peak_k <= {KW{1'b0}};
      peak_value <= {CW{1'b0}};
      scan_mu <= {PW{1'b0}};
      scan_kp <= {KW{1'b0}};
      scan_cu <= {CW{1'b0}};
      scan_kq <= {KW{1'b0}};
      scan_cd <= {CW{1'b0}};
    end else begin
      if (scan_start) noise_sum <= {NW{1'b0}};
      cell_valid <= 1'b0;

      // Form cell k - 1 as each word arrives
      if (valid_s4) begin
        if (!down) noise_sum <= noise_sum + {{(NW - PW - 1) {1'b0}}, word_s4};
        word_prev <= word_s4;
        if (k_s4 == {KW{1'b0}}) begin
          word_first <= word_s4;
          first_lo <= p_lo_s4;
          first_hi <= p_hi_s4;
          first_x <= x_s4;
        end else begin
          cell_valid <= 1'b1;
          cell_k <= k_s4 - 1'b1;
          cell_value <= {1'b0, word_prev} + {1'b0, word_s4};
        end
      end

      // Close the fold with the first word
      if (state == ST_WRAP) begin
        cell_valid <= 1'b1;
        cell_k <= LAST_WORD;
        cell_value <= {1'b0, word_prev} + {1'b0, word_first};
      end

      // Keep the largest cell, the lower index on a tie
      if (cell_valid && (cell_k == {KW{1'b0}} || cell_value > peak_value)) begin
        peak_k <= cell_k;
        peak_value <= cell_value;
      end

      if (state == ST_FINISH) begin
        scan_mu <= noise_sum[NW-1:ACQ_AW];
        scan_kq <= peak_k;
        scan_cd <= peak_value;
      end

      // The up peak is final two cycles into the down pass
      if (state == ST_READ && down && addr == 2) begin
        scan_kp <= peak_k;
        scan_cu <= peak_value;
      end
    end
  end

  // Largest down cell of each group of H/16 bins
  reg [KW-1:0] run_k;
  reg [CW-1:0] run_cell;
  reg [KW-1:0] group_k[0:GROUPS-1];
  reg [CW-1:0] group_cell[0:GROUPS-1];
  wire group_first = (cell_k[GW-1:0] == {GW{1'b0}});
  wire group_last = (cell_k[GW-1:0] == {GW{1'b1}});
  wire run_take = group_first | (cell_value > run_cell);
  wire [KW-1:0] run_k_next = run_take ? cell_k : run_k;
  wire [CW-1:0] run_cell_next = run_take ? cell_value : run_cell;

  integer group;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_k <= {KW{1'b0}};
      run_cell <= {CW{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_k[group] <= {KW{1'b0}};
        group_cell[group] <= {CW{1'b0}};
      end
    end else if (cell_valid && down) begin
      run_k <= run_k_next;
      run_cell <= run_cell_next;
      if (group_last) begin
        group_k[cell_k[KW-1:GW]] <= run_k_next;
        group_cell[cell_k[KW-1:GW]] <= run_cell_next;
      end
    end
  end

  // Values at the bins of each entry
  reg [PW-1:0] up_pow[0:7];
  reg [PW-1:0] dn_pow[0:7];
  reg [4*DW-1:0] near_x[0:1];
  reg [4*DW-1:0] next_x[0:1];
  reg [CW-1:0] cell_at[0:1];
  reg [PW:0] up_outer[0:3];
  reg [PW:0] dn_outer[0:3];

  integer entry;
  always @(posedge clk) begin
    for (entry = 0; entry < 2; entry = entry + 1) begin
      if (valid_s4) begin
        // Lower bin of each pair
        if (k_s4 == (down ? scan_kd[entry*KW+:KW] : scan_ku[entry*KW+:KW])) begin
          if (down) begin
            dn_pow[4*entry]   <= p_lo_s4;
            dn_pow[4*entry+2] <= p_hi_s4;
          end else begin
            up_pow[4*entry] <= p_lo_s4;
            up_pow[4*entry+2] <= p_hi_s4;
            near_x[entry] <= x_s4;
          end
        end

        // Word powers one below and two above the pair, where the fold wraps freely
        if (k_s4 == (down ? scan_kd[entry*KW+:KW] : scan_ku[entry*KW+:KW]) - 1'b1) begin
          if (down) dn_outer[2*entry] <= word_s4;
          else up_outer[2*entry] <= word_s4;
        end
        if (k_s4 == (down ? scan_kd[entry*KW+:KW] : scan_ku[entry*KW+:KW]) + {{(KW - 2) {1'b0}}, 2'd2}) begin
          if (down) dn_outer[2*entry+1] <= word_s4;
          else up_outer[2*entry+1] <= word_s4;
        end

        // Upper bin of each pair
        if (k_s4 != {KW{1'b0}} &&
            k_s4 - 1'b1 == (down ? scan_kd[entry*KW+:KW] : scan_ku[entry*KW+:KW])) begin
          if (down) begin
            dn_pow[4*entry+1] <= p_lo_s4;
            dn_pow[4*entry+3] <= p_hi_s4;
          end else begin
            up_pow[4*entry+1] <= p_lo_s4;
            up_pow[4*entry+3] <= p_hi_s4;
            next_x[entry] <= x_s4;
          end
        end
      end

      // Bin H follows bin H - 1, so the last pair wraps to word 0 swapped
      if (state == ST_WRAP &&
          (down ? scan_kd[entry*KW+:KW] : scan_ku[entry*KW+:KW]) == LAST_WORD) begin
        if (down) begin
          dn_pow[4*entry+1] <= first_hi;
          dn_pow[4*entry+3] <= first_lo;
        end else begin
          up_pow[4*entry+1] <= first_hi;
          up_pow[4*entry+3] <= first_lo;
          next_x[entry] <= {first_x[2*DW-1:0], first_x[4*DW-1:2*DW]};
        end
      end

      // Cell at the end of the up pass
      if (state == ST_READ && down && addr == {KW{1'b0}}) begin
        cell_at[entry] <= {2'b00, up_pow[4*entry]} + {2'b00, up_pow[4*entry+1]} +
            {2'b00, up_pow[4*entry+2]} + {2'b00, up_pow[4*entry+3]};
      end
    end
  end

  // Pair differences, and pair sums where a window spans two chirps
  wire pair_load = (state == ST_READ) && down && (addr == {KW{1'b0}});
  genvar part;
  generate
    for (part = 0; part < 8; part = part + 1) begin : g_pair
      wire [DW-1:0] near_part = near_x[part/4][(part%4)*DW+:DW];
      wire [DW-1:0] next_part = next_x[part/4][(part%4)*DW+:DW];
      reg  [ZW-1:0] z_value;

      always @(posedge clk) begin
        if (pair_load) z_value <= {near_part[DW-1], near_part} - {next_part[DW-1], next_part};
      end

      assign scan_up_z[part*ZW+:ZW] = z_value;

      if (ACQ_N == 2 * CHIRP_N) begin : g_sum
        reg [ZW-1:0] y_value;

        always @(posedge clk) begin
          if (pair_load) y_value <= {near_part[DW-1], near_part} + {next_part[DW-1], next_part};
        end

        assign scan_up_y[part*ZW+:ZW] = y_value;
      end else begin : g_no_sum
        assign scan_up_y[part*ZW+:ZW] = {ZW{1'b0}};
      end
    end
  endgenerate

  genvar slot;
  generate
    for (slot = 0; slot < 8; slot = slot + 1) begin : g_out
      assign scan_up_pow[slot*PW+:PW] = up_pow[slot];
      assign scan_dn_pow[slot*PW+:PW] = dn_pow[slot];
    end
    for (slot = 0; slot < 4; slot = slot + 1) begin : g_outer
      assign scan_up_outer[slot*(PW+1)+:PW+1] = up_outer[slot];
      assign scan_dn_outer[slot*(PW+1)+:PW+1] = dn_outer[slot];
    end
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_cell
      assign scan_up_cell[slot*CW+:CW] = cell_at[slot];
    end
    for (slot = 0; slot < GROUPS; slot = slot + 1) begin : g_group
      assign scan_group_k[slot*KW+:KW] = group_k[slot];
      assign scan_group_cell[slot*CW+:CW] = group_cell[slot];
    end
  endgenerate

endmodule
