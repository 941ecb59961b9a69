// Contract nets watched by the testbench

interface plk_probe_if (
    input logic clk,
    input logic rst_n
);
  logic            [31:0] frame_newest;
  logic                   frame_any;
  logic                   conf_accept;
  logic            [ 4:0] conf_channel;
  logic            [31:0] conf_tsync_frame;
  logic            [31:0] conf_freq;
  logic                   pil_update;
  logic            [ 5:0] pil_update_id;
  logic                   overrun;
  logic                   context_free;
  logic                   start_accept;
  logic            [ 4:0] start_channel;
  logic            [ 5:0] start_id;
  logic                   snap_req;
  logic                   smp_pop;
  logic            [ 7:0] smp_ovr_cnt;
  logic            [ 7:0] swap_cnt;
  logic            [31:0] swap_frame;
  logic            [ 7:0] active_count;
  logic                   drop;
  logic                   data_accept;
  logic            [31:0] data_frame;
  logic                   record_close;
  logic            [ 5:0] free_id;

  // Event counts since the last reset
  int unsigned            conf_count = 0;
  int unsigned            update_count = 0;
  int unsigned            overrun_count = 0;
  int unsigned            free_count = 0;
  int                     watched_id = 0;
  int unsigned            watched_updates = 0;
  int                     channel_watch = -1;
  int                     channel_id = -1;
  int unsigned            channel_updates = 0;
  longint unsigned        last_conf_cycle = 0;
  longint unsigned        last_snap_cycle = 0;
  int unsigned            pop_count = 0;
  logic            [ 7:0] pop_ovr_cnt = 0;
  logic            [ 7:0] last_swap_cnt = 0;
  longint unsigned        cycle = 0;

  // Load figures since the last reset
  int unsigned            drop_count = 0;
  int unsigned            start_count = 0;
  int unsigned            close_count = 0;
  int unsigned            peak_active = 0;
  longint unsigned        peak_active_cycle = 0;
  int                     peak_backlog = 0;
  int                     record_queue = 0;
  int                     peak_record_queue = 0;
  int unsigned            free_faults = 0;
  bit                     id_busy               [64];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conf_count <= 0;
      update_count <= 0;
      overrun_count <= 0;
      free_count <= 0;
      watched_updates <= 0;
      channel_id <= -1;
      channel_updates <= 0;
    end else begin
      // Follow the context that the watched channel's latest burst took
      if (start_accept && int'(start_channel) == channel_watch) begin
        channel_id <= int'(start_id);
        channel_updates <= 0;
      end else if (pil_update && int'(pil_update_id) == channel_id) begin
        channel_updates <= channel_updates + 1;
      end
      if (conf_accept) begin
        conf_count <= conf_count + 1;
        last_conf_cycle <= cycle;
      end
      if (pil_update) update_count <= update_count + 1;
      if (pil_update && pil_update_id == 6'(watched_id)) watched_updates <= watched_updates + 1;
      if (overrun) overrun_count <= overrun_count + 1;
      if (context_free) free_count <= free_count + 1;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) if (rst_n && snap_req) last_snap_cycle <= cycle;

  // Log the frame at which each swap took effect
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_swap_cnt <= 0;
      plk_tb_log_pkg::swap_frames.delete();
    end else if (swap_cnt != last_swap_cnt) begin
      plk_tb_log_pkg::swap_frames.push_back(swap_frame);
      last_swap_cnt <= swap_cnt;
    end
  end

  // Log every accepted confirmation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plk_tb_log_pkg::conf_channel.delete();
      plk_tb_log_pkg::conf_tsync.delete();
      plk_tb_log_pkg::conf_freq.delete();
    end else if (conf_accept) begin
      plk_tb_log_pkg::conf_channel.push_back(int'(conf_channel));
      plk_tb_log_pkg::conf_tsync.push_back(conf_tsync_frame);
      plk_tb_log_pkg::conf_freq.push_back(conf_freq);
    end
  end

  // Log the FIFO entries that are inserted zeros, by their order since reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_count   <= 0;
      pop_ovr_cnt <= 0;
      plk_tb_log_pkg::in_lost.delete();
    end else if (smp_pop) begin
      if (smp_ovr_cnt != pop_ovr_cnt) plk_tb_log_pkg::in_lost.push_back(pop_count);
      pop_count   <= pop_count + 1;
      pop_ovr_cnt <= smp_ovr_cnt;
    end
  end

  // Follow context occupancy, ring backlog and the record queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count <= 0;
      start_count <= 0;
      close_count <= 0;
      peak_active <= 0;
      peak_backlog <= 0;
      record_queue <= 0;
      peak_record_queue <= 0;
      free_faults <= 0;
      foreach (id_busy[i]) id_busy[i] <= 1'b0;
    end else begin
      if (int'(active_count) > peak_active) begin
        peak_active <= int'(active_count);
        peak_active_cycle <= cycle;
      end
      if (drop) drop_count <= drop_count + 1;
      if (data_accept && int'(frame_newest - data_frame) > peak_backlog)
        peak_backlog <= int'(frame_newest - data_frame);

      // A record is queued at its close token and leaves with its free pulse
      if (record_close || context_free) begin
        record_queue <= record_queue + int'(record_close) - int'(context_free);
        if (record_queue + int'(record_close) - int'(context_free) > peak_record_queue)
          peak_record_queue <= record_queue + int'(record_close) - int'(context_free);
      end
      if (record_close) close_count <= close_count + 1;

      // An id starts only while idle and is freed only while started
      if (context_free) begin
        if (!id_busy[free_id]) free_faults <= free_faults + 1;
        id_busy[free_id] <= 1'b0;
      end
      if (start_accept) begin
        start_count <= start_count + 1;
        if (id_busy[start_id]) free_faults <= free_faults + 1;
        id_busy[start_id] <= 1'b1;
      end
    end
  end
endinterface
