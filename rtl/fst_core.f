rtl/fst_pkg.sv
rtl/fst_plan_pkg.sv
rtl/fst_me_pkg.sv
rtl/fst_clkgate.sv
rtl/fst_ram_1p.sv
rtl/fst_ram_1r1w.sv
rtl/fst_fifo.sv
rtl/fst_axi_slice.sv
rtl/fst_axi_rd.sv
rtl/fst_axi_wr.sv
rtl/fst_axi_master.sv
rtl/fst_regs_axil.sv
rtl/fst_regs_desc.sv
rtl/fst_regs.sv
rtl/fst_sched_div.sv
rtl/fst_sched_timeline.sv
rtl/fst_sched.sv
rtl/fst_decim_luma.sv
rtl/fst_decim_reader.sv
rtl/fst_decim_stats.sv
rtl/fst_decim.sv
rtl/fst_plan_fetch.sv
rtl/fst_plan_proj.sv
rtl/fst_plan_emit.sv
rtl/fst_fallback.sv
rtl/fst_pwr.sv
rtl/fst_plan.sv
rtl/fst_tcache_tags.sv
rtl/fst_tcache_parts.sv
rtl/fst_tcache_fill.sv
rtl/fst_tcache_data.sv
rtl/fst_tcache.sv
rtl/fst_interp_bilinear.sv
rtl/fst_interp_mode.sv
rtl/fst_interp_blend.sv
rtl/fst_interp.sv
rtl/fst_out.sv
rtl/fst_me_op_pkg.sv
rtl/fst_me_refine.sv
rtl/fst_me_issue.sv
rtl/fst_me_fetch.sv
rtl/fst_me_field.sv
rtl/fst_me.sv
rtl/fst_swin_load.sv
rtl/fst_swin_read.sv
rtl/fst_swin.sv
rtl/fst_sad_array.sv
rtl/fst_vpp_ring.sv
rtl/fst_vpp_median.sv
rtl/fst_vpp_check.sv
rtl/fst_vpp.sv
rtl/fst_frc_top.sv
