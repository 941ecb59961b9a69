// Contract nets watched by the testbench

interface plk_probe_if (
    input logic clk,
    input logic rst_n
);
  logic            [31:0] frame_newest;
  logic                   frame_any;
  logic                   conf_accept;
  logic                   pil_update;
  logic            [ 5:0] pil_update_id;
  logic                   overrun;
  logic                   context_free;
  logic                   start_accept;
  logic            [ 4:0] start_channel;
  logic            [ 5:0] start_id;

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
  longint unsigned        cycle = 0;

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
endinterface
