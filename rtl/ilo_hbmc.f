+incdir+rtl/prim
rtl/pkg/ilo_pkg.sv
rtl/ecc/ilo_gf_table_pkg.sv
rtl/ecc/ilo_gf_pkg.sv
rtl/prim/ilo_fifo.sv
rtl/prim/ilo_ram_1r1w.sv
rtl/prim/ilo_rr_arb.sv
rtl/prim/ilo_rst_sync.sv
rtl/fe/ilo_addr_map.sv
rtl/fe/ilo_axi_wr.sv
rtl/fe/ilo_rob.sv
rtl/fe/ilo_axi_rd.sv
rtl/fe/ilo_enq.sv
rtl/sched/ilo_sched_lowest.sv
rtl/sched/ilo_sched_pick_mux.sv
rtl/sched/ilo_sched_age.sv
rtl/sched/ilo_sched_mode.sv
rtl/sched/ilo_sched_bank_decode.sv
rtl/sched/ilo_sched_rdq.sv
rtl/sched/ilo_sched_wrq.sv
rtl/sched/ilo_hazard.sv
rtl/sched/ilo_sched.sv
rtl/sched/ilo_bank_state.sv
rtl/sched/ilo_timing.sv
rtl/sched/ilo_refresh.sv
rtl/sched/ilo_cmd_issue.sv
rtl/retry/ilo_retry_pkg.sv
rtl/retry/ilo_retry_search.sv
rtl/retry/ilo_retry_window.sv
rtl/retry/ilo_retry_events.sv
rtl/retry/ilo_retry.sv
rtl/ecc/ilo_rs_enc.sv
rtl/ecc/ilo_rs_syndrome.sv
rtl/ecc/ilo_rs_correct.sv
rtl/ecc/ilo_rs_dec.sv
rtl/data/ilo_dead_pin.sv
rtl/data/ilo_wr_data.sv
rtl/data/ilo_rd_return.sv
rtl/errlog/ilo_errlog.sv
rtl/regs/ilo_regs.sv
rtl/seq/ilo_phy_seq.sv
rtl/scrub/ilo_scrub.sv
rtl/top/ilo_channel.sv
rtl/top/ilo_hbmc.sv
