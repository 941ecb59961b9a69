// Reference model imports

package plk_model_pkg;

  import "DPI-C" function int plk_model_config(
    input int num_ch,
    input int num_ctx,
    input int acq_n,
    input int max_pilot_spacing,
    input int max_payload
  );
  import "DPI-C" function string plk_model_error();
  import "DPI-C" function void plk_model_verbose(input int level);
  import "DPI-C" function void plk_rng_seed(input longint unsigned seed);
  import "DPI-C" function longint unsigned plk_rng_u64();
  import "DPI-C" function real plk_rng_uniform();
  import "DPI-C" function real plk_rng_gauss();
  import "DPI-C" function int plk_coef_design(input int variant);
  import "DPI-C" function int plk_coef(input int index);
  import "DPI-C" function void plk_scene_clear(input longint unsigned seed);
  import "DPI-C" function void plk_scene_noise(input real sigma);
  import "DPI-C" function int plk_scene_burst(
    input int  channel,
    input real offset_hz,
    input real rate_hz_s,
    input real start,
    input real amplitude
  );
  import "DPI-C" function int plk_scene_burst_abs(
    input real freq_hz,
    input real rate_hz_s,
    input real start,
    input real amplitude
  );
  import "DPI-C" function int plk_scene_chirp(
    input int  channel,
    input real offset_hz,
    input real start,
    input real amplitude,
    input int  count
  );
  import "DPI-C" function int plk_burst_format(
    input int burst,
    input int rate_code,
    input int rolloff,
    input int pilot_len,
    input int pilot_spacing,
    input int payload_len,
    input int unsigned sync_word
  );
  import "DPI-C" function int plk_burst_cfg(
    input int burst,
    input int unsigned cfg,
    input int unsigned sync_word
  );
  import "DPI-C" function int plk_burst_phase(
    input int  burst,
    input real theta0
  );
  import "DPI-C" function int plk_burst_clock(
    input int  burst,
    input real ppm
  );
  import "DPI-C" function int plk_burst_payload_seed(
    input int burst,
    input longint unsigned seed
  );
  import "DPI-C" function int plk_burst_payload_bit(
    input int burst,
    input int index,
    input int value
  );
  import "DPI-C" function int plk_burst_get_bit(
    input int burst,
    input int index
  );
  import "DPI-C" function int plk_burst_symbols(input int burst);
  import "DPI-C" function real plk_burst_tsync(input int burst);
  import "DPI-C" function real plk_snr_amplitude(
    input real snr_db,
    input real sigma
  );
  import "DPI-C" function int unsigned plk_scene_sample(input longint unsigned index);
  import "DPI-C" function int unsigned plk_scene_next();
  import "DPI-C" function void plk_dc_reset();
  import "DPI-C" function int unsigned plk_dc_step(
    input int unsigned sample,
    input int shift,
    input int bypass
  );
  import "DPI-C" function int plk_dc_accumulator(input int component);
  import "DPI-C" function void plk_chz_reset();
  import "DPI-C" function int plk_chz_coef_write(
    input int index,
    input int value
  );
  import "DPI-C" function int plk_chz_swap();
  import "DPI-C" function int plk_chz_push(input int unsigned sample);
  import "DPI-C" function int unsigned plk_chz_out(input int channel);
  import "DPI-C" function int unsigned plk_chz_frame();
  import "DPI-C" function int plk_chz_swap_count();
  import "DPI-C" function int plk_chz_swap_pending();
  import "DPI-C" function void plk_acq_reset();
  import "DPI-C" function void plk_acq_thresholds(
    input int pre,
    input int det,
    input int conf
  );
  import "DPI-C" function void plk_acq_channel_enable(input int unsigned mask);
  import "DPI-C" function int plk_acq_push_frame_sample(
    input int channel,
    input int unsigned sample
  );
  import "DPI-C" function int plk_acq_end_frame();
  import "DPI-C" function int plk_acq_conf_count();
  import "DPI-C" function int plk_acq_conf_get(
    input int index,
    output int channel,
    output int unsigned tsync_frame,
    output int tsync_frac,
    output int freq,
    output int metric
  );
  import "DPI-C" function int plk_acq_dup_count();
  import "DPI-C" function int plk_acq_discard_count();
  import "DPI-C" function int plk_acq_chirp(
    input int index,
    input int imag
  );
  import "DPI-C" function int plk_acq_twiddle(
    input int index,
    input int imag
  );
  import "DPI-C" function int plk_rot_sine(input int index);
  import "DPI-C" function int plk_tim_angle(
    input longint re,
    input longint im
  );
  import "DPI-C" function int plk_llr_table(
    input int which,
    input int index
  );
  import "DPI-C" function void plk_chain_reset();
  import "DPI-C" function int plk_stage_push(
    input int stage,
    input int kind,
    input int id,
    input int channel,
    input int unsigned frame,
    input bit [159:0] arg
  );
  import "DPI-C" function int plk_chain_push(
    input int kind,
    input int id,
    input int channel,
    input int unsigned frame,
    input bit [159:0] arg
  );
  import "DPI-C" function int plk_stage_out_count(input int stage);
  import "DPI-C" function int plk_stage_out_get(
    input int stage,
    input int index,
    output int kind,
    output int id,
    output int channel,
    output int unsigned frame,
    output bit [159:0] arg
  );
  import "DPI-C" function void plk_stage_out_clear(input int stage);
  import "DPI-C" function int plk_stage_push_tok(
    input int stage,
    input bit [204:0] token
  );
  import "DPI-C" function int plk_chain_push_tok(input bit [204:0] token);
  import "DPI-C" function int plk_stage_out_tok(
    input int stage,
    input int index,
    output bit [204:0] token
  );
  import "DPI-C" function int plk_rot_update(
    input int id,
    input int unsigned frame,
    input int freq,
    input int rate
  );
  import "DPI-C" function int plk_upd_count();
  import "DPI-C" function int plk_upd_get(
    input int index,
    output int id,
    output int unsigned frame,
    output int freq,
    output int rate
  );
  import "DPI-C" function int plk_end_count();
  import "DPI-C" function int plk_end_get(
    input int index,
    output int id,
    output int unsigned frame,
    output int code
  );
  import "DPI-C" function void plk_out_reset();
  import "DPI-C" function int plk_out_push(
    input int kind,
    input int id,
    input int channel,
    input int unsigned frame,
    input bit [159:0] arg
  );
  import "DPI-C" function int plk_out_rec_count();
  import "DPI-C" function int plk_out_rec_words(input int record);
  import "DPI-C" function longint unsigned plk_out_rec_word(
    input int record,
    input int word
  );
  import "DPI-C" function int plk_out_rec_keep(
    input int record,
    input int word
  );
  import "DPI-C" function void plk_block_reset();
  import "DPI-C" function int plk_block_event(
    input int unsigned frame,
    input int kind,
    input int unsigned arg0,
    input int unsigned arg1,
    input int unsigned arg2
  );
  import "DPI-C" function int plk_block_push(
    input int unsigned sample,
    input longint unsigned time_base
  );
  import "DPI-C" function int plk_block_overrun(input longint unsigned time_base);
  import "DPI-C" function int plk_block_finish();
  import "DPI-C" function int unsigned plk_block_frame();
  import "DPI-C" function int unsigned plk_block_counter(input int which);
  import "DPI-C" function int plk_rec_count();
  import "DPI-C" function int plk_rec_words(input int record);
  import "DPI-C" function longint unsigned plk_rec_word(
    input int record,
    input int word
  );
  import "DPI-C" function int plk_rec_llr_count(input int record);
  import "DPI-C" function int plk_rec_llr(
    input int record,
    input int index
  );
  import "DPI-C" function int plk_rec_find(
    input int channel,
    input int unsigned tsync_frame
  );
  import "DPI-C" function int plk_rec_closed(input int record);
  import "DPI-C" function int unsigned plk_rec_end_frame(input int record);
  import "DPI-C" function int plk_rec_alt_status(input int record);
  import "DPI-C" function int plk_rec_cut_count(
    input int record,
    input int unsigned end_frame
  );

endpackage
