rtl/data/au_data_pkg.sv
rtl/port/au_axi_burst_pkg.sv
rtl/mshr/au_mshr_pkg.sv
rtl/evict/au_evict_pkg.sv
rtl/regs/au_regs_pkg.sv
rtl/memport/au_mem_pkg.sv
rtl/dmhome/au_dm_pkg.sv
rtl/snoop/au_snoop_pkg.sv
rtl/port/au_axi_order.sv
rtl/port/au_axi_slots.sv
rtl/port/au_axi_rd_req.sv
rtl/port/au_axi_rob.sv
rtl/port/au_axi_wr_data.sv
rtl/port/au_axi_wr_resp.sv
rtl/port/au_axi_port.sv
rtl/arb/au_req_replay.sv
rtl/arb/au_req_arb.sv
rtl/tag/au_tag_init.sv
rtl/tag/au_tag_array.sv
rtl/tag/au_tag_decide.sv
rtl/tag/au_home_decide.sv
rtl/maint/au_walk_decide.sv
rtl/snoop/au_snoop_decide.sv
rtl/tag/au_tag_pipe.sv
rtl/data/au_data_queue.sv
rtl/data/au_data_bank.sv
rtl/data/au_data_array.sv
rtl/mshr/au_mshr_id_queue.sv
rtl/mshr/au_mshr_info_ram.sv
rtl/mshr/au_mshr_lookup.sv
rtl/mshr/au_mshr_runner.sv
rtl/mshr/au_mshr_alloc.sv
rtl/mshr/au_mshr_send.sv
rtl/mshr/au_mshr_data.sv
rtl/mshr/au_mshr_finish.sv
rtl/mshr/au_mshr.sv
rtl/evict/au_evict_memory.sv
rtl/evict/au_evict.sv
rtl/host/au_host_err_queue.sv
rtl/host/au_host_agent.sv
rtl/bias/au_bias_table.sv
rtl/bias/au_bias_flip.sv
rtl/bias/au_bias.sv
rtl/maint/au_walk.sv
rtl/maint/au_maint.sv
rtl/regs/au_regs_apb.sv
rtl/regs/au_regs_errlog.sv
rtl/regs/au_regs.sv
rtl/memport/au_mem_write_table.sv
rtl/memport/au_mem_master.sv
rtl/memport/au_mem_port.sv
rtl/dmhome/au_dm_intake.sv
rtl/dmhome/au_dm_lookup.sv
rtl/dmhome/au_dm_issue.sv
rtl/dmhome/au_dm_send.sv
rtl/dmhome/au_dm_home.sv
rtl/snoop/au_snoop.sv
