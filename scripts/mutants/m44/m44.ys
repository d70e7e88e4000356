# The design and its copy with the mutant are read one after the other, each
# flattened into the wrapper at the formal configuration, and proved equal
# output by output by induction over two cycles. Flops of the two copies are
# matched by name, and those without reset are taken to start from the same
# value.
read_slang --ignore-assertions rtl/avh_pkg.sv rtl/avh_gb_pkg.sv rtl/common/avh_fifo.sv rtl/common/avh_free_pick.sv rtl/common/avh_rr_arb.sv rtl/common/avh_ram_1r1w.sv rtl/avh_gb_apply_field.sv rtl/avh_gb_apply.sv rtl/avh_gb_agg_lists.sv rtl/avh_gb_agg_writes.sv rtl/avh_gb_agg_turn.sv rtl/avh_gb_agg_engine.sv avh_m44_engine.sv --top avh_m44_engine
rename avh_m44_engine gold
design -stash gold
read_slang --ignore-assertions rtl/avh_pkg.sv rtl/avh_gb_pkg.sv rtl/common/avh_fifo.sv rtl/common/avh_free_pick.sv rtl/common/avh_rr_arb.sv rtl/common/avh_ram_1r1w.sv rtl/avh_gb_apply_field.sv rtl/avh_gb_apply.sv rtl/avh_gb_agg_lists.sv rtl/avh_gb_agg_writes.sv rtl/avh_gb_agg_turn.sv mutant/avh_gb_agg_engine.sv avh_m44_engine.sv --top avh_m44_engine
rename avh_m44_engine gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
proc
opt_clean
memory_map
opt_clean
async2sync

# The mutated flop is left out of the matching, so that its readers in the
# copy see its own value and not the design's
cd gate
rename \u_agg.r_last_q \u_agg.r_last_mutant_q
cd ..

equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
