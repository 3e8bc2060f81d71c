+incdir+rtl
rtl/crs_axi_writer.v
rtl/crs_axil_slave.v
rtl/crs_bank_window.v
rtl/crs_capture.v
rtl/crs_capture_readout.v
rtl/crs_capture_errq.v
rtl/crs_capture_poison.v
rtl/crs_copy_reg.v
rtl/crs_desc_buf.v
rtl/crs_dwt53.v
rtl/crs_dwt53_levels.v
rtl/crs_dwt53_lift.v
rtl/crs_dwt53_errq.v
rtl/crs_dwt53_outq.v
rtl/crs_dwt97_delay.v
rtl/crs_dwt97_mult.v
rtl/crs_dwt97_lift.v
rtl/crs_dwt97_path.v
rtl/crs_dwt97_errq.v
rtl/crs_dwt97_queues.v
rtl/crs_dwt97_flags.v
rtl/crs_dwt97.v
rtl/crs_dwt_sched.v
rtl/crs_err_tally.v
rtl/crs_err_log.v
rtl/crs_feature.v
rtl/crs_feature_energy.v
rtl/crs_feature_energy_ratio.v
rtl/crs_feature_errq.v
rtl/crs_front_end_errq.v
rtl/crs_front_end_high_pass.v
rtl/crs_front_end_round.v
rtl/crs_front_end_ms_square.v
rtl/crs_front_end_ms_diff.v
rtl/crs_front_end_ms_update.v
rtl/crs_front_end_mean_square.v
rtl/crs_front_end_lane.v
rtl/crs_front_end.v
rtl/crs_log2_table.v
rtl/crs_pay_fifo.v
rtl/crs_ram_flop.v
rtl/crs_ram_secded.v
rtl/crs_ram_sp.v
rtl/crs_record.v
rtl/crs_record_errq.v
rtl/crs_record_plan.v
rtl/crs_reg_events.v
rtl/crs_reg_ring.v
rtl/crs_reg_banks.v
rtl/crs_reg_config.v
rtl/crs_reg_control.v
rtl/crs_reg_read.v
rtl/crs_regfile.v
rtl/crs_rice.v
rtl/crs_rice_pack.v
rtl/crs_scrub.v
rtl/crs_secded_dec.v
rtl/crs_secded_enc.v
rtl/crs_sync2.v
rtl/crs_sync_vote.v
rtl/crs_timebase.v
rtl/crs_tmr_copy.v
rtl/crs_tmr_counter.v
rtl/crs_tmr_word.v
rtl/crs_tree.v
rtl/crs_tree_bank.v
rtl/crs_tree_walker.v
rtl/crs_trigger.v
rtl/crs_trigger_hit.v
rtl/crs_trigger_history.v
rtl/crs_trigger_holdoff.v
rtl/crs_trigger_slot.v
rtl/crs_top.v
