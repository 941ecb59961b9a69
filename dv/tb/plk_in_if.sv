// Input stream and time base

interface plk_in_if (
    input logic clk,
    input logic rst_n
);
  import plk_model_pkg::plk_scene_next;
  import plk_tb_log_pkg::*;

  logic            [31:0] tdata;
  logic                   tvalid;
  logic                   tready;
  logic            [63:0] time_base;

  // Source and pacing, set by the driver class
  int                     source = 0;
  int                     noise_amplitude = 64;
  longint                 rate_num = 0;
  longint                 rate_den = 1;
  int                     gap_permille = 0;
  bit                     enabled = 0;

  // Count of accepted samples since the log was cleared
  int unsigned            sent_count = 0;
  longint unsigned        offered = 0;

  longint                 phase = 0;
  bit                     pending = 0;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
  end

  function automatic bit [31:0] next_sample();
    bit [15:0] i_part;
    bit [15:0] q_part;
    case (source)
      2: return plk_scene_next();
      1: begin
        i_part = 16'($signed($urandom_range(0, 2 * noise_amplitude)) - noise_amplitude);
        q_part = 16'($signed($urandom_range(0, 2 * noise_amplitude)) - noise_amplitude);
        return {q_part, i_part};
      end
      default: return 32'd0;
    endcase
  endfunction

  // Offer samples at the set rate and log each accepted one
  always @(posedge clk) begin
    if (pending && tvalid && tready) begin
      in_data.push_back(tdata);
      in_time.push_back(time_base);
      sent_count <= sent_count + 1;
      pending = 0;
      tvalid <= 1'b0;
    end

    // Drop an offer on reset
    if (!rst_n && pending) begin
      pending = 0;
      tvalid <= 1'b0;
    end

    if (enabled) phase = phase + rate_num;
    if (!pending && phase >= rate_den) begin
      phase = phase - rate_den;
      if (gap_permille == 0 || $urandom_range(0, 999) >= gap_permille) begin
        tdata   <= next_sample();
        tvalid  <= 1'b1;
        offered <= offered + 1;
        pending = 1;
      end
    end
    if (phase > 4 * rate_den) phase = 4 * rate_den;
  end
endinterface
