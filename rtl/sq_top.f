rtl/sq_pkg.sv
rtl/sq_array_pkg.sv
rtl/sq_gj_pkg.sv
rtl/sq_array.sv
rtl/sq_array_cell.sv
rtl/sq_array_coef.sv
rtl/sq_array_coef_bank.sv
rtl/sq_array_delay.sv
rtl/sq_array_drain.sv
rtl/sq_array_quad.sv
rtl/sq_array_seq.sv
rtl/sq_array_stage.sv
rtl/sq_array_stage_build.sv
rtl/sq_array_stage_filter.sv
rtl/sq_array_stage_gram.sv
rtl/sq_array_stage_sample.sv
rtl/sq_csr.sv
rtl/sq_cvt.sv
rtl/sq_cvt_coef.sv
rtl/sq_cvt_f2fix.sv
rtl/sq_cvt_fix2f.sv
rtl/sq_cvt_load.sv
rtl/sq_dma.sv
rtl/sq_dma_fetch_tab.sv
rtl/sq_dma_gather.sv
rtl/sq_dma_rd.sv
rtl/sq_dma_wr.sv
rtl/sq_dma_wr_port.sv
rtl/sq_fifo.sv
rtl/sq_fp_round.sv
rtl/sq_fp_add.sv
rtl/sq_fp_cmsub.sv
rtl/sq_fp_mul.sv
rtl/sq_fp_recip.sv
rtl/sq_fp_recip_seed.sv
rtl/sq_fp_rsqrt.sv
rtl/sq_fp_rsqrt_seed.sv
rtl/sq_fpu.sv
rtl/sq_gj.sv
rtl/sq_gj_mag2.sv
rtl/sq_gj_pipe.sv
rtl/sq_gj_pivot.sv
rtl/sq_gj_rdout.sv
rtl/sq_gj_rr.sv
rtl/sq_gj_slot.sv
rtl/sq_gj_store.sv
rtl/sq_hbuf.sv
rtl/sq_hbuf_bank.sv
rtl/sq_hbuf_land.sv
rtl/sq_hbuf_read.sv
rtl/sq_hbuf_select.sv
rtl/sq_jobq.sv
rtl/sq_jobq_axi.sv
rtl/sq_jobq_check.sv
rtl/sq_jobq_cost.sv
rtl/sq_post.sv
rtl/sq_post_factor.sv
rtl/sq_post_pack.sv
rtl/sq_post_record.sv
rtl/sq_post_round.sv
rtl/sq_post_scale.sv
rtl/sq_ram_1r1w.sv
rtl/sq_ram_sp.sv
rtl/sq_reset.sv
rtl/sq_sched.sv
rtl/sq_top.sv
