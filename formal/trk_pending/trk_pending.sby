[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -D MRJ_TRK_CHANNELS=4 -D MRJ_TRK_LANES=2 mrj_pkg.sv mrj_ram_sp_mask.sv mrj_ram_sp.sv mrj_trk_pkg.sv mrj_trk_ram_wide.sv mrj_trk_corr_nco.sv mrj_trk_corr_align.sv mrj_trk_corr_lane.sv mrj_trk_corr_tree.sv mrj_trk_corr_lanes.sv mrj_trk_corr.sv mrj_trk_pending_checks.sv mrj_trk_pending_watch.sv mrj_trk_pending_bind.sv mrj_formal_trk_corr.sv --top mrj_formal_trk_corr
# Every output of the lane datapath becomes a free value. The cut comes before
# prep, so that no cell is shared between the lanes and the rest.
select -set cuts t:* a:src=*mrj_trk_corr_lanes.sv* %i t:* a:src=*mrj_trk_corr_nco.sv* %i %u t:* a:src=*mrj_trk_corr_align.sv* %i %u t:* a:src=*mrj_trk_corr_lane.sv* %i %u t:* a:src=*mrj_trk_corr_tree.sv* %i %u
cutpoint @cuts
prep -top mrj_formal_trk_corr

[files]
formal/mrj_formal.svh
rtl/common/mrj_assert.svh
rtl/common/mrj_pkg.sv
rtl/common/mrj_ram_sp_mask.sv
rtl/common/mrj_ram_sp.sv
rtl/trk/mrj_trk_pkg.sv
rtl/trk/mrj_trk_ram_wide.sv
rtl/trk/corr/mrj_trk_corr_nco.sv
rtl/trk/corr/mrj_trk_corr_align.sv
rtl/trk/corr/mrj_trk_corr_lane.sv
rtl/trk/corr/mrj_trk_corr_tree.sv
rtl/trk/corr/mrj_trk_corr_lanes.sv
rtl/trk/corr/mrj_trk_corr.sv
formal/trk_pending/mrj_trk_pending_checks.sv
formal/trk_pending/mrj_trk_pending_watch.sv
formal/trk_pending/mrj_trk_pending_bind.sv
formal/trk_pending/mrj_formal_trk_corr.sv
