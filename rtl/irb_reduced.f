rtl/cfg/irb_cfg_reduced_pkg.sv
rtl/irb_pkg.sv
rtl/irb_gf_mul.sv
rtl/models/fakeram7_128x64.sv
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram7_256x32.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeregfile_128x64.sv
rtl/models/fakeregfile_32x46.sv
rtl/models/fakeregfile_64x64.sv
rtl/irb_ram_pkg.sv
rtl/irb_ram_array.sv
rtl/irb_ram_macro_tile.sv
rtl/irb_ram_sp.sv
rtl/irb_ram_ff.sv
rtl/irb_ram_1r1w.sv
rtl/irb_trow_check.sv
rtl/irb_flush_check.sv
rtl/irb_chan_merge.sv
rtl/irb_chan_qam.sv
rtl/irb_chan.sv
rtl/irb_list_sorter.sv
rtl/irb_vnu_front.sv
rtl/irb_vnu_back.sv
rtl/irb_cnu_scale.sv
rtl/irb_ecn.sv
rtl/irb_cnu.sv
rtl/irb_sched_pkg.sv
rtl/irb_planner.sv
rtl/irb_sched_record.sv
rtl/irb_sched_ctx.sv
rtl/irb_sched_plan.sv
rtl/irb_sched_fetch.sv
rtl/irb_sched_ann.sv
rtl/irb_sched.sv
rtl/irb_dec_pass.sv
rtl/irb_dec_pack.sv
rtl/irb_dec.sv
rtl/irb_smp_store.sv
rtl/irb_post_store.sv
rtl/irb_prep.sv
rtl/irb_pipe.sv
rtl/irb_core.sv
rtl/irb_dma_pkg.sv
rtl/irb_host_pkg.sv
rtl/irb_rm_pkg.sv
rtl/irb_host_regs.sv
rtl/irb_host_fetch.sv
rtl/irb_host_loads.sv
rtl/irb_host_dec.sv
rtl/irb_host_engine.sv
rtl/irb_host_result.sv
rtl/irb_host_pick.sv
rtl/irb_host_window.sv
rtl/irb_host_ring.sv
rtl/irb_host_stream.sv
rtl/irb_host_retire.sv
rtl/irb_host_irq.sv
rtl/irb_host_rings.sv
rtl/irb_host.sv
rtl/irb_dma_fifo.sv
rtl/irb_dma_rd.sv
rtl/irb_dma_wr_queue.sv
rtl/irb_dma_wr.sv
rtl/irb_dma.sv
rtl/irb_gearbox.sv
rtl/irb_rm_seq.sv
rtl/irb_col_fetch.sv
rtl/irb_enc_stair.sv
rtl/irb_enc_synd.sv
rtl/irb_enc_parity.sv
rtl/irb_enc_pack.sv
rtl/irb_enc.sv
rtl/irb_harq_walk.sv
rtl/irb_harq_acc.sv
rtl/irb_harq_wb.sv
rtl/irb_harq_src.sv
rtl/irb_harq_load.sv
rtl/irb_harq_rd.sv
rtl/irb_harq_job.sv
rtl/irb_harq.sv
rtl/irb_recip_div.sv
rtl/irb_code_edge.sv
rtl/irb_code_span.sv
rtl/irb_code_load.sv
rtl/irb_code.sv
rtl/irb_code_arb.sv
rtl/irb_out.sv
rtl/irb_top_host.sv
rtl/irb_top_decoder.sv
rtl/irb_top.sv
