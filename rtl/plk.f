// Polokwane-RX design files
common/plk_ram_sp.v
common/plk_ram_1r1w.v
common/plk_rst_sync.v
plk_acq.v
plk_acq_cand.v
plk_acq_chirp_rom.v
plk_acq_cordic.v
plk_acq_dechirp.v
plk_acq_fft.v
plk_acq_fft_bf.v
plk_acq_fft_tw.v
plk_acq_mulcmp.v
plk_acq_reader.v
plk_acq_release.v
plk_acq_resolve.v
plk_acq_spec.v
plk_acq_twiddle_rom.v
plk_chz.v
plk_chz_fft.v
plk_chz_pfb.v
plk_chz_ring.v
plk_chz_round.v
plk_cpi.v
plk_cpi_buf.v
plk_cpi_rot.v
plk_ctx.v
plk_ctx_hist.v
plk_ctx_row.v
plk_in.v
plk_llr.v
plk_llr_log.v
plk_llr_recip.v
plk_mf.v
plk_mf_taps.v
plk_out.v
plk_pil.v
plk_pil_cordic.v
plk_pil_est.v
plk_pil_mul.v
plk_pil_rec.v
plk_reg.v
plk_rot.v
plk_rot_hb.v
plk_rot_sin.v
plk_rot_tok_delay.v
plk_tim.v
plk_tim_cordic.v
plk_tim_farrow.v
plk_top.v
