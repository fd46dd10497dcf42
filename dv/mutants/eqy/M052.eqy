# Extent table read request in idle cycles

# Prove in the pool map, because the manager alone is not equivalent. A
# command accepted in a cycle of the load sweep would check stale read data
# that the extra reads change, and only the pool map keeps the sweep and the
# ready input apart.
# Replace the table macro by its split model, a black-box array and the read
# register. The array sees identical ports in both designs, so only the read
# register differs, and it is read only in the cycle after a command was
# accepted with a read in both designs.
# Start the manager in its idle state, its reset value. Leave the manager
# state, the read path, the accept, refuse and drain terms and every net that
# the read data feeds before a flop unmatched, so that the read register sits
# in one partition with the state that guards it. PDR proves those partitions
# without a depth bound.
# Run no opt pass, because opt_merge would share a state compare with a
# matched port and so cut the state logic apart.

[gold]
read_slang -DSYNTHESIS --top hf_pool_map --blackboxed-module hf_eqy_array_256x32 gold/rtl/pkg/hf_pkg.sv gold/rtl/prim/hf_ram_1p.sv gold/rtl/core/hf_ext_mgr.sv gold/rtl/core/hf_pool_map.sv gold/dv/mutants/eqy/fakeram7_256x32_split.sv
hierarchy -top hf_pool_map
proc
flatten
opt_clean
setattr -set init 3'b000 w:gen_ext_mgr.u_ext_mgr.state_q

[gate]
read_slang -DSYNTHESIS --top hf_pool_map --blackboxed-module hf_eqy_array_256x32 gate/rtl/pkg/hf_pkg.sv gate/rtl/prim/hf_ram_1p.sv gate/rtl/core/hf_ext_mgr.sv gate/rtl/core/hf_pool_map.sv gold/dv/mutants/eqy/fakeram7_256x32_split.sv
hierarchy -top hf_pool_map
proc
flatten
opt_clean
setattr -set init 3'b000 w:gen_ext_mgr.u_ext_mgr.state_q

[match hf_pool_map]
gold-nomatch *u_ext_mgr.state_q
gold-nomatch *u_ext_mgr.state_d
gold-nomatch *u_ext_mgr.table_req
gold-nomatch *u_ext_mgr.table_we
gold-nomatch *u_ext_mgr.table_rdata
gold-nomatch *u_ext_mgr.check_entry
gold-nomatch *u_ext_mgr.new_entry
gold-nomatch *u_ext_mgr.check_ok
gold-nomatch *u_ext_mgr.word_d
gold-nomatch *u_ext_mgr.perm_d
gold-nomatch *u_ext_mgr.hosts_d
gold-nomatch *u_ext_mgr.status_d
gold-nomatch *u_ext_mgr.main_valid
gold-nomatch *u_ext_mgr.main_event
gold-nomatch *u_table.req_i
gold-nomatch *u_table.we_i
gold-nomatch *u_table.rdata_o
gold-nomatch *u_table.*.row_ce
gold-nomatch *u_table.*.ce_in
gold-nomatch *u_table.*.we_in
gold-nomatch *u_table.*.rd_out
gold-nomatch *u_table.*.tile_rdata
gold-nomatch *u_table.*.rdata_row
gold-nomatch *u_table.*.row_q
gold-nomatch load_valid
gold-nomatch ready_o
gold-nomatch *u_ext_mgr.load_valid_i
gold-nomatch *u_ext_mgr.ready_i
gold-nomatch *u_ext_mgr.accept
gold-nomatch *u_ext_mgr.refuse
gold-nomatch *u_ext_mgr.drain_free
gold-nomatch *u_ext_mgr.drain_timeout

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr

# Prove every net as a whole instead of bit by bit. eqy starts one solver
# process per partition, and per-bit partitions of the wide data nets cost
# a thousand or more of them for a few seconds of solving.
[collect *]
join *
