// Input ingest and DC removal

module plk_in (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tvalid,
    s_axis_tready,
    time_base,
    reg_dc_bypass,
    reg_dc_shift,
    in_smp_valid,
    in_smp_data,
    in_smp_time,
    in_smp_ovr_cnt,
    chz_smp_ready,
    in_ovr_evt
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  `include "plk_params.vh"
  `include "plk_defs.vh"

  // FIFO size, the entries above the limit are kept for inserted zeros
  localparam FIFO_DEPTH = 32;
  localparam FIFO_AW = 5;
  localparam [FIFO_AW:0] FIFO_LIMIT = 24;
  localparam [FIFO_AW:0] FIFO_FULL = FIFO_DEPTH;

  // Only the last sample of a frame keeps its timestamp, so the FIFO never
  // holds more timestamps than frames
  localparam POS_W = (FRAME_INPUTS > 1) ? $clog2(FRAME_INPUTS) : 1;
  localparam [31:0] LAST_POS_FULL = FRAME_INPUTS - 1;
  localparam [POS_W-1:0] LAST_POS = LAST_POS_FULL[POS_W-1:0];
  localparam TIME_DEPTH = (FIFO_DEPTH + FRAME_INPUTS - 1) / FRAME_INPUTS;
  localparam TIME_AW = (TIME_DEPTH > 1) ? $clog2(TIME_DEPTH) : 1;
  localparam [31:0] TIME_LAST_FULL = TIME_DEPTH - 1;
  localparam [TIME_AW-1:0] TIME_LAST = TIME_LAST_FULL[TIME_AW-1:0];
  localparam PEND_W = 16;

  // Arrival times of frame ends that are still pending zeros
  localparam PEND_TIMES = 16;
  localparam PT_AW = 4;
  localparam [PT_AW:0] PT_FULL = PEND_TIMES;
  localparam ACC_W = 32;

  input clk;
  input rst_n;

  input [CPLX_W-1:0] s_axis_tdata;
  input s_axis_tvalid;
  output s_axis_tready;
  input [TS_W-1:0] time_base;

  input reg_dc_bypass;
  input [DC_SHIFT_W-1:0] reg_dc_shift;

  output in_smp_valid;
  output [CPLX_W-1:0] in_smp_data;
  output [TS_W-1:0] in_smp_time;
  output [OVRC_W-1:0] in_smp_ovr_cnt;
  input chz_smp_ready;
  output in_ovr_evt;

  // Accepted beat
  reg in_ready_q;
  reg in_beat_valid_s1;
  reg [CPLX_W-1:0] in_beat_data_s1;
  reg [TS_W-1:0] in_beat_time_s1;

  // DC loop
  reg signed [ACC_W-1:0] in_acc_i_q;
  reg signed [ACC_W-1:0] in_acc_q_q;
  wire signed [ACC_W-1:0] in_x_i_s1;
  wire signed [ACC_W-1:0] in_x_q_s1;
  wire signed [ACC_W-1:0] in_est_i_s1;
  wire signed [ACC_W-1:0] in_est_q_s1;
  wire signed [ACC_W-1:0] in_diff_i_s1;
  wire signed [ACC_W-1:0] in_diff_q_s1;
  wire signed [ACC_W-1:0] in_acc_next_i_s1;
  wire signed [ACC_W-1:0] in_acc_next_q_s1;
  wire [SMP_W-1:0] in_y_i_s1;
  wire [SMP_W-1:0] in_y_q_s1;
  wire [CPLX_W-1:0] in_filtered_s1;

  // FIFO and overrun state
  reg [CPLX_W-1:0] in_fifo_data[0:FIFO_DEPTH-1];
  reg [TS_W-1:0] in_frame_time[0:TIME_DEPTH-1];
  reg [POS_W-1:0] in_wr_pos_q;
  reg [POS_W-1:0] in_rd_pos_q;
  reg [TIME_AW-1:0] in_time_wr_q;
  reg [TIME_AW-1:0] in_time_rd_q;
  wire in_wr_last;
  wire in_rd_last;
  reg [FIFO_DEPTH-1:0] in_fifo_zero_q;
  reg [FIFO_AW-1:0] in_wr_ptr_q;
  reg [FIFO_AW-1:0] in_rd_ptr_q;
  reg [FIFO_AW:0] in_count_q;
  reg [PEND_W-1:0] in_pend_cnt_q;
  reg [TS_W-1:0] in_pend_times[0:PEND_TIMES-1];
  reg [PT_AW-1:0] in_pt_wr_q;
  reg [PT_AW-1:0] in_pt_rd_q;
  reg [PT_AW:0] in_pt_count_q;
  reg [PT_AW:0] in_run_ends_q;
  reg [TS_W-1:0] in_run_time_q;
  reg [OVRC_W-1:0] in_ovr_out_q;
  reg in_ovr_evt_q;

  // Write decision
  reg in_wr_en;
  reg in_wr_zero;
  reg [TS_W-1:0] in_wr_time;
  reg in_lost;
  reg in_to_pend;
  reg in_from_pend;
  reg in_acc_en;
  reg in_reserve;
  wire in_room;
  wire in_pop;
  wire in_pend_any;
  wire in_pend_max;
  wire [POS_W-1:0] in_pend_pos;
  wire in_pend_end;
  wire in_pt_have;
  wire in_pt_push;
  wire in_pt_pop;
  wire in_run_full;
  wire in_lost_end;

  // Saturate an 18-bit difference to 16 bits
  function [SMP_W-1:0] saturate;
    input [ACC_W-1:0] value;
    begin
      if (value[ACC_W-1] && (value[ACC_W-2:SMP_W-1] != {(ACC_W - SMP_W) {1'b1}}))
        saturate = {1'b1, {(SMP_W - 1) {1'b0}}};
      else if (!value[ACC_W-1] && (value[ACC_W-2:SMP_W-1] != {(ACC_W - SMP_W) {1'b0}}))
        saturate = {1'b0, {(SMP_W - 1) {1'b1}}};
      else saturate = value[SMP_W-1:0];
    end
  endfunction

  // Accept every beat once out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
      in_beat_valid_s1 <= 1'b0;
    end else begin
      in_ready_q <= 1'b1;
      in_beat_valid_s1 <= s_axis_tvalid & in_ready_q;
    end
  end

  always @(posedge clk) begin
    if (s_axis_tvalid && in_ready_q) begin
      in_beat_data_s1 <= s_axis_tdata;
      in_beat_time_s1 <= time_base;
    end
  end

  assign s_axis_tready = in_ready_q;

  // Subtract the DC estimate
  assign in_x_i_s1 = {{(ACC_W - SMP_W) {in_beat_data_s1[SMP_W-1]}}, in_beat_data_s1[SMP_W-1:0]};
  assign in_x_q_s1 = {
    {(ACC_W - SMP_W) {in_beat_data_s1[CPLX_W-1]}}, in_beat_data_s1[CPLX_W-1:SMP_W]
  };
  assign in_est_i_s1 = in_acc_i_q >>> reg_dc_shift;
  assign in_est_q_s1 = in_acc_q_q >>> reg_dc_shift;
  assign in_diff_i_s1 = in_x_i_s1 - in_est_i_s1;
  assign in_diff_q_s1 = in_x_q_s1 - in_est_q_s1;
  assign in_y_i_s1 = saturate(in_diff_i_s1);
  assign in_y_q_s1 = saturate(in_diff_q_s1);
  assign in_filtered_s1 = reg_dc_bypass ? in_beat_data_s1 : {in_y_q_s1, in_y_i_s1};

  // Decide between a sample, an inserted zero and a pending zero
  assign in_room = (in_count_q != FIFO_FULL);
  assign in_pend_any = (in_pend_cnt_q != {PEND_W{1'b0}});
  assign in_pend_max = (in_pend_cnt_q == {PEND_W{1'b1}});

  // Find the frame position of a sample that becomes pending
  assign in_pend_pos = in_wr_pos_q + in_pend_cnt_q[POS_W-1:0];
  assign in_pend_end = in_to_pend && !in_pend_max && (in_pend_pos == LAST_POS);
  assign in_pt_have = (in_pt_count_q != {(PT_AW + 1) {1'b0}});

  // Count the frame ends of a run of lost samples. The first PEND_TIMES keep
  // their own arrival time and later ones take the last of those, so the times
  // follow the input alone. A run ends only with a normal write, which waits
  // for every pending zero, so the queue is empty when a run starts.
  assign in_run_full = (in_run_ends_q == PT_FULL);
  assign in_lost_end = in_pend_end || (in_reserve && in_wr_last);

  // Queue a pending frame end's own arrival time
  assign in_pt_push = in_pend_end && !in_run_full;
  assign in_pt_pop = in_from_pend && in_wr_last && in_pt_have;

  always @(*) begin
    in_wr_en = 1'b0;
    in_wr_zero = 1'b0;
    in_wr_time = in_beat_time_s1;
    in_lost = 1'b0;
    in_to_pend = 1'b0;
    in_from_pend = 1'b0;
    in_acc_en = 1'b0;
    in_reserve = 1'b0;

    if (in_pend_any) begin
      if (in_room) begin
        in_wr_en = 1'b1;
        in_wr_zero = 1'b1;
        in_wr_time = in_pt_have ? in_pend_times[in_pt_rd_q] : in_run_time_q;
        in_from_pend = 1'b1;
      end
      if (in_beat_valid_s1) begin
        in_lost = 1'b1;
        in_to_pend = 1'b1;
      end
    end else if (in_beat_valid_s1) begin
      if (in_count_q < FIFO_LIMIT) begin
        in_wr_en  = 1'b1;
        in_acc_en = 1'b1;
      end else if (in_room) begin
        in_wr_en = 1'b1;
        in_wr_zero = 1'b1;
        in_wr_time = in_run_full ? in_run_time_q : in_beat_time_s1;
        in_lost = 1'b1;
        in_reserve = 1'b1;
      end else begin
        in_lost = 1'b1;
        in_to_pend = 1'b1;
      end
    end
  end

  // Sum the three terms in one expression so that synthesis builds one
  // carry-save stage and one carry chain, which keeps the loop inside a cycle.
  assign in_acc_next_i_s1 = in_acc_i_q + in_x_i_s1 - in_est_i_s1;
  assign in_acc_next_q_s1 = in_acc_q_q + in_x_q_s1 - in_est_q_s1;

  // Update the DC accumulators, cleared while bypassed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_acc_i_q <= {ACC_W{1'b0}};
      in_acc_q_q <= {ACC_W{1'b0}};
    end else if (reg_dc_bypass) begin
      in_acc_i_q <= {ACC_W{1'b0}};
      in_acc_q_q <= {ACC_W{1'b0}};
    end else if (in_acc_en) begin
      in_acc_i_q <= in_acc_next_i_s1;
      in_acc_q_q <= in_acc_next_q_s1;
    end
  end

  // Write the FIFO, and the timestamp of a frame's last sample
  assign in_wr_last = (in_wr_pos_q == LAST_POS);
  assign in_rd_last = (in_rd_pos_q == LAST_POS);

  always @(posedge clk) begin
    if (in_wr_en) in_fifo_data[in_wr_ptr_q] <= in_wr_zero ? {CPLX_W{1'b0}} : in_filtered_s1;
    if (in_wr_en && in_wr_last) in_frame_time[in_time_wr_q] <= in_wr_time;
    if (in_pt_push) in_pend_times[in_pt_wr_q] <= in_beat_time_s1;
  end

  assign in_pop = in_smp_valid & chz_smp_ready;

  // Count frame positions on both sides of the FIFO
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wr_pos_q  <= {POS_W{1'b0}};
      in_rd_pos_q  <= {POS_W{1'b0}};
      in_time_wr_q <= {TIME_AW{1'b0}};
      in_time_rd_q <= {TIME_AW{1'b0}};
    end else begin
      if (in_wr_en) begin
        in_wr_pos_q <= in_wr_last ? {POS_W{1'b0}} : in_wr_pos_q + 1'b1;
        if (in_wr_last) begin
          in_time_wr_q <= (in_time_wr_q == TIME_LAST) ? {TIME_AW{1'b0}} : in_time_wr_q + 1'b1;
        end
      end
      if (in_pop) begin
        in_rd_pos_q <= in_rd_last ? {POS_W{1'b0}} : in_rd_pos_q + 1'b1;
        if (in_rd_last) begin
          in_time_rd_q <= (in_time_rd_q == TIME_LAST) ? {TIME_AW{1'b0}} : in_time_rd_q + 1'b1;
        end
      end
    end
  end

  // Pointers, occupancy, pending zeros and the running zero count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_fifo_zero_q <= {FIFO_DEPTH{1'b0}};
      in_wr_ptr_q <= {FIFO_AW{1'b0}};
      in_rd_ptr_q <= {FIFO_AW{1'b0}};
      in_count_q <= {(FIFO_AW + 1) {1'b0}};
      in_pend_cnt_q <= {PEND_W{1'b0}};
      in_ovr_out_q <= {OVRC_W{1'b0}};
      in_ovr_evt_q <= 1'b0;
      in_pt_wr_q <= {PT_AW{1'b0}};
      in_pt_rd_q <= {PT_AW{1'b0}};
      in_pt_count_q <= {(PT_AW + 1) {1'b0}};
      in_run_ends_q <= {(PT_AW + 1) {1'b0}};
      in_run_time_q <= {TS_W{1'b0}};
    end else begin
      if (in_wr_en) begin
        in_fifo_zero_q[in_wr_ptr_q] <= in_wr_zero;
        in_wr_ptr_q <= in_wr_ptr_q + 1'b1;
      end
      if (in_pop) begin
        in_rd_ptr_q  <= in_rd_ptr_q + 1'b1;
        in_ovr_out_q <= in_smp_ovr_cnt;
      end
      in_count_q <= in_count_q + {{FIFO_AW{1'b0}}, in_wr_en} - {{FIFO_AW{1'b0}}, in_pop};

      if (in_to_pend && !in_from_pend && !in_pend_max) in_pend_cnt_q <= in_pend_cnt_q + 1'b1;
      else if (in_from_pend && !in_to_pend) in_pend_cnt_q <= in_pend_cnt_q - 1'b1;

      if (in_pt_push) in_pt_wr_q <= in_pt_wr_q + 1'b1;
      if (in_pt_pop) in_pt_rd_q <= in_pt_rd_q + 1'b1;
      in_pt_count_q <= in_pt_count_q + {{PT_AW{1'b0}}, in_pt_push} - {{PT_AW{1'b0}}, in_pt_pop};

      if (in_acc_en) in_run_ends_q <= {(PT_AW + 1) {1'b0}};
      else if (in_lost_end && !in_run_full) begin
        in_run_ends_q <= in_run_ends_q + 1'b1;
        in_run_time_q <= in_beat_time_s1;
      end

      in_ovr_evt_q <= in_lost;
    end
  end

  assign in_smp_valid = (in_count_q != {(FIFO_AW + 1) {1'b0}});
  assign in_smp_data = in_fifo_data[in_rd_ptr_q];
  assign in_smp_time = in_frame_time[in_time_rd_q];
  assign in_smp_ovr_cnt = in_ovr_out_q + {{(OVRC_W - 1) {1'b0}}, in_fifo_zero_q[in_rd_ptr_q]};
  assign in_ovr_evt = in_ovr_evt_q;

endmodule
