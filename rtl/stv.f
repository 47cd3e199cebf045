rtl/common/stv_pkg.sv
rtl/common/stv_secded_pkg.sv
rtl/common/stv_h3_table_pkg.sv
rtl/common/stv_ram_1rw.sv
rtl/common/stv_ram_1r1w.sv
rtl/common/stv_rst_sync.sv
rtl/common/stv_secded_enc.sv
rtl/common/stv_secded_dec.sv
rtl/common/stv_h3_hash.sv
rtl/common/stv_fifo.sv
rtl/common/stv_credit_counter.sv
rtl/req/stv_req_pkg.sv
rtl/req/stv_req_store_queue.sv
rtl/req/stv_req_store_pipe.sv
rtl/req/stv_req_sdb.sv
rtl/req/stv_req_load_pipe.sv
rtl/req/stv_req_miss_table.sv
rtl/req/stv_req.sv
rtl/data/stv_data_correct.sv
rtl/data/stv_data_sched.sv
rtl/data/stv_data_fix.sv
rtl/data/stv_data_line_rd.sv
rtl/data/stv_data_line_wr.sv
rtl/data/stv_data_scrub.sv
rtl/data/stv_data.sv
rtl/tag/stv_tag_copy.sv
rtl/tag/stv_tag_plru.sv
rtl/tag/stv_tag_victim.sv
rtl/tag/stv_tag_hit.sv
rtl/tag/stv_tag_repair.sv
rtl/tag/stv_tag.sv
rtl/txs/stv_txs_capacity.sv
rtl/txs/stv_txs_first.sv
rtl/txs/stv_txs_locate.sv
rtl/txs/stv_txs_lookup.sv
rtl/txs/stv_txs.sv
rtl/abt/stv_abt_token.sv
rtl/abt/stv_abt_thread.sv
rtl/abt/stv_abt.sv
rtl/sig/stv_sig_signature.sv
rtl/sig/stv_sig_victim.sv
rtl/sig/stv_sig.sv
rtl/mshr/stv_mshr_pkg.sv
rtl/mshr/stv_mshr_alloc.sv
rtl/mshr/stv_mshr_file.sv
rtl/mshr/stv_mshr_wake.sv
rtl/mshr/stv_mshr_victim.sv
rtl/mshr/stv_mshr_install_write.sv
rtl/mshr/stv_mshr_install_seq.sv
rtl/mshr/stv_mshr_install.sv
rtl/mshr/stv_mshr_copy.sv
rtl/mshr/stv_mshr.sv
rtl/wb/stv_wb.sv
rtl/fab/stv_fab_track.sv
rtl/fab/stv_fab.sv
rtl/snp/stv_snp_conflict.sv
rtl/snp/stv_snp.sv
rtl/ras/stv_ras_counters.sv
rtl/ras/stv_ras.sv
rtl/top/stv_top.sv
