[tasks]
coarse
fine
reach
reach_cycle
sync1_coarse
sync1_fine
sync1_reach
sync1_reach_fine
place
place_wide
recheck
recheck_fine
recheck_reach
drive

[options]
coarse: mode prove
coarse: depth 6
fine: mode prove
fine: depth 6
reach: mode cover
reach: depth 20
reach_cycle: mode cover
reach_cycle: depth 30
sync1_coarse: mode prove
sync1_coarse: depth 6
sync1_fine: mode prove
sync1_fine: depth 6
sync1_reach: mode cover
sync1_reach: depth 30
sync1_reach_fine: mode cover
sync1_reach_fine: depth 20
place: mode prove
place_wide: mode prove
recheck: mode prove
recheck: depth 4
recheck_fine: mode prove
recheck_fine: depth 4
recheck_reach: mode cover
recheck_reach: depth 12
drive: mode prove
drive: depth 4

# ABC's dc2 rewrites the placement arithmetic before PDR, which then finishes
# in a third to a half less time
[engines]
coarse: smtbmc yices
fine: smtbmc bitwuzla
reach: smtbmc bitwuzla
reach_cycle: smtbmc bitwuzla
sync1_coarse: smtbmc bitwuzla
sync1_fine: smtbmc bitwuzla
sync1_reach: smtbmc bitwuzla
sync1_reach_fine: smtbmc bitwuzla
place: abc dc2; pdr
place_wide: abc dc2; pdr
recheck: smtbmc bitwuzla
recheck_fine: smtbmc bitwuzla
recheck_reach: smtbmc bitwuzla
drive: smtbmc yices

[script]
coarse: read_slang -DSYNTHESIS -G FINE_EN=0 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_chan.sv --top fv_sync_chan
fine: read_slang -DSYNTHESIS -G FINE_EN=1 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_chan.sv --top fv_sync_chan
reach: read_slang -DSYNTHESIS -G FINE_EN=1 -G GUARD_NS=16 -G WAIT_LIMIT=0 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_chan.sv --top fv_sync_chan
reach_cycle: read_slang -DSYNTHESIS -G FINE_EN=0 -G GUARD_NS=16 -G WAIT_LIMIT=0 -G CYCLE_COVER=1 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_chan.sv --top fv_sync_chan
coarse: prep -top fv_sync_chan
fine: prep -top fv_sync_chan
reach: prep -top fv_sync_chan
reach_cycle: prep -top fv_sync_chan
sync1_coarse: read_slang -DSYNTHESIS -G FINE_EN=0 -G SYNC1_USE=1 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_chan.sv --top fv_sync_chan
sync1_fine: read_slang -DSYNTHESIS -G FINE_EN=1 -G SYNC1_USE=1 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_chan.sv --top fv_sync_chan
sync1_reach: read_slang -DSYNTHESIS -G FINE_EN=0 -G SYNC1_USE=1 -G GUARD_NS=16 -G WAIT_LIMIT=0 -G CYCLE_COVER=1 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_chan.sv --top fv_sync_chan
sync1_reach_fine: read_slang -DSYNTHESIS -G FINE_EN=1 -G SYNC1_USE=1 -G GUARD_NS=16 -G WAIT_LIMIT=0 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_chan.sv --top fv_sync_chan
sync1_coarse: prep -top fv_sync_chan
sync1_fine: prep -top fv_sync_chan
sync1_reach: prep -top fv_sync_chan
sync1_reach_fine: prep -top fv_sync_chan
place: read_slang -DSYNTHESIS odc_pkg.sv odc_sync_place.sv fv_sync_place.sv --top fv_sync_place
place_wide: read_slang -DSYNTHESIS -G SIGMA=119 -G STEPS=2 odc_pkg.sv odc_sync_place.sv fv_sync_place.sv --top fv_sync_place
place: prep -top fv_sync_place
place_wide: prep -top fv_sync_place
recheck: read_slang -DSYNTHESIS -G FINE_EN=0 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_recheck.sv --top fv_sync_recheck
recheck_fine: read_slang -DSYNTHESIS -G FINE_EN=1 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_recheck.sv --top fv_sync_recheck
recheck_reach: read_slang -DSYNTHESIS -G FINE_EN=1 odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv fv_sync_recheck.sv --top fv_sync_recheck
recheck: prep -top fv_sync_recheck
recheck_fine: prep -top fv_sync_recheck
recheck_reach: prep -top fv_sync_recheck
drive: read_slang -DSYNTHESIS odc_pkg.sv odc_seq_pkg.sv odc_sync_place.sv odc_sync_chan.sv odc_sync.sv fv_sync_drive.sv --top fv_sync_drive
drive: prep -top fv_sync_drive

[files]
../../../rtl/odc_pkg.sv
../../../rtl/odc_seq_pkg.sv
../../../rtl/odc_sync_place.sv
../../../rtl/odc_sync_chan.sv
../../../rtl/odc_sync.sv
fv_sync_chan.sv
fv_sync_place.sv
fv_sync_recheck.sv
fv_sync_drive.sv
