rtl/common/ftd_fifo.v
rtl/common/ftd_ram_1r1w.v
rtl/common/ftd_ram_sp.v
rtl/common/ftd_rst_sync.v
rtl/bm/ftd_bm.v
rtl/bm/ftd_bm_derand.v
rtl/bm/ftd_bm_layout.v
rtl/bm/ftd_bm_read.v
rtl/bm/ftd_bm_read_radix4.v
rtl/bm/ftd_bm_tail.v
rtl/csr/ftd_csr.v
rtl/csr/ftd_csr_apply.v
rtl/csr/ftd_csr_code.v
rtl/csr/ftd_csr_labels.v
rtl/csr/ftd_csr_profile.v
rtl/csr/ftd_csr_read.v
rtl/csr/ftd_csr_slots.v
rtl/csr/ftd_csr_stats.v
rtl/csr/ftd_csr_table.v
rtl/csr/ftd_csr_write.v
rtl/ctl/ftd_ctl_sched.v
rtl/ctl/ftd_ctl_seq.v
rtl/engine/ftd_engine.v
rtl/engine/ftd_engine_join.v
rtl/engine/ftd_engine_slot.v
rtl/in/ftd_in.v
rtl/in/ftd_in_gain.v
rtl/in/ftd_in_quant.v
rtl/llr/ftd_llr.v
rtl/llr/ftd_llr_check.v
rtl/llr/ftd_llr_dec.v
rtl/llr/ftd_llr_ext.v
rtl/llr/ftd_llr_lambda.v
rtl/llr/ftd_llr_maxstar.v
rtl/llr/ftd_llr_reorder.v
rtl/out/ftd_out.v
rtl/out/ftd_out_drops.v
rtl/pi/ftd_pi.v
rtl/pi/ftd_pi_ecc_check.v
rtl/pi/ftd_pi_ecc_fix.v
rtl/pi/ftd_pi_stream.v
rtl/pi/ftd_pi_xbank.v
rtl/pi/ftd_pi_xqueue.v
rtl/pi/ftd_pi_xram.v
rtl/ring/ftd_ring.v
rtl/ring/ftd_ring_copy.v
rtl/siso/ftd_siso.v
rtl/siso/ftd_siso_acs.v
rtl/siso/ftd_siso_acs_radix4.v
rtl/siso/ftd_siso_gamma.v
rtl/siso/ftd_siso_inbuf.v
rtl/siso/ftd_siso_join.v
rtl/siso/ftd_siso_sched.v
rtl/siso/ftd_siso_seed.v
rtl/siso/ftd_siso_term.v
rtl/siso/ftd_siso_unit.v
rtl/siso/ftd_siso_unit_radix4.v
rtl/sync/ftd_sync.v
rtl/sync/ftd_sync_boundary.v
rtl/sync/ftd_sync_corr.v
rtl/sync/ftd_sync_decide.v
rtl/sync/ftd_sync_frame.v
rtl/sync/ftd_sync_list.v
rtl/sync/ftd_sync_prep.v
rtl/top/ftd_top.v
rtl/top/ftd_small.v
