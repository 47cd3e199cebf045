[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS stv_pkg.sv stv_txs_capacity.sv stv_txs_first.sv stv_txs_locate.sv stv_txs_lookup.sv stv_txs.sv stv_abt_token.sv stv_abt_thread.sv stv_abt.sv stv_abt_formal.sv --top stv_abt_formal
prep -top stv_abt_formal

[files]
../../rtl/common/stv_pkg.sv
../../rtl/txs/stv_txs_capacity.sv
../../rtl/txs/stv_txs_first.sv
../../rtl/txs/stv_txs_locate.sv
../../rtl/txs/stv_txs_lookup.sv
../../rtl/txs/stv_txs.sv
../../rtl/abt/stv_abt_token.sv
../../rtl/abt/stv_abt_thread.sv
../../rtl/abt/stv_abt.sv
stv_abt_formal.sv
