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
rtl/req/stv_req.sv
rtl/data/stv_data.sv
rtl/tag/stv_tag.sv
rtl/txs/stv_txs.sv
rtl/abt/stv_abt.sv
rtl/sig/stv_sig.sv
rtl/mshr/stv_mshr.sv
rtl/wb/stv_wb.sv
rtl/fab/stv_fab.sv
rtl/snp/stv_snp.sv
rtl/ras/stv_ras.sv
rtl/top/stv_top.sv
