[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top ftd_pi_llr_formal -I . --blackboxed-module ftd_bm --blackboxed-module ftd_siso --blackboxed-module ftd_pi_ecc_fix ftd_ram_free.sv ftd_ram_sp.v ftd_fifo.v ftd_pi.v ftd_pi_stream.v ftd_pi_ecc_check.v ftd_pi_ecc_fix.v ftd_pi_xram.v ftd_engine.v ftd_engine_join.v ftd_engine_slot.v ftd_ctl_seq.v ftd_bm.v ftd_bm_derand.v ftd_bm_layout.v ftd_bm_read.v ftd_bm_tail.v ftd_siso.v ftd_siso_acs.v ftd_siso_gamma.v ftd_siso_inbuf.v ftd_siso_join.v ftd_siso_sched.v ftd_siso_seed.v ftd_siso_term.v ftd_siso_unit.v ftd_llr.v ftd_llr_check.v ftd_llr_dec.v ftd_llr_ext.v ftd_llr_lambda.v ftd_llr_maxstar.v ftd_llr_reorder.v ftd_pi_llr_formal.sv
hierarchy -top ftd_pi_llr_formal
cutpoint -blackbox
cutpoint w:u_engine.ftd_llr_min_abs w:u_engine.ftd_llr_crc_pass w:u_pi.ram_rdata w:u_engine.ftd_eng_ch_rdata
prep -top ftd_pi_llr_formal
memory_map
opt_clean
setundef -undriven -anyseq
setundef -anyseq

[files]
ftd_ram_free.sv
../../rtl/common/ftd_ram_sp.v
../../rtl/common/ftd_fifo.v
../../rtl/pi/ftd_pi.v
../../rtl/pi/ftd_pi_stream.v
../../rtl/pi/ftd_pi_ecc_check.v
../../rtl/pi/ftd_pi_ecc_fix.v
../../rtl/pi/ftd_pi_xram.v
../../rtl/engine/ftd_engine.v
../../rtl/engine/ftd_engine_join.v
../../rtl/engine/ftd_engine_slot.v
../../rtl/ctl/ftd_ctl_seq.v
../../rtl/bm/ftd_bm.v
../../rtl/bm/ftd_bm_derand.v
../../rtl/bm/ftd_bm_layout.v
../../rtl/bm/ftd_bm_read.v
../../rtl/bm/ftd_bm_tail.v
../../rtl/siso/ftd_siso.v
../../rtl/siso/ftd_siso_acs.v
../../rtl/siso/ftd_siso_gamma.v
../../rtl/siso/ftd_siso_inbuf.v
../../rtl/siso/ftd_siso_join.v
../../rtl/siso/ftd_siso_sched.v
../../rtl/siso/ftd_siso_seed.v
../../rtl/siso/ftd_siso_term.v
../../rtl/siso/ftd_siso_unit.v
../../rtl/llr/ftd_llr.v
../../rtl/llr/ftd_llr_check.v
../../rtl/llr/ftd_llr_dec.v
../../rtl/llr/ftd_llr_ext.v
../../rtl/llr/ftd_llr_lambda.v
../../rtl/llr/ftd_llr_maxstar.v
../../rtl/llr/ftd_llr_reorder.v
../../rtl/include/ftd_defs.vh
../../rtl/include/ftd_eng_defs.vh
../../rtl/include/ftd_radix4_defs.vh
../../rtl/include/ftd_llr_defs.vh
../../rtl/include/ftd_siso_defs.vh
ftd_pi_llr_formal.sv
