# =============================================================================
# ingress_rail.eqy : row 115 against the unchanged ingress
# =============================================================================

# The runner links gold to rtl/ and gate to the row's faulty copy in the
# folder it runs from. The reduced build has fewer sample lanes than the
# shipped one and the same logic in each lane and in the rail flags.

[gold]
read_slang -DFORMAL -DERU_REDUCED gold/eru_pkg.sv gold/eru_ingress.sv --top eru_ingress
prep -top eru_ingress
memory_map
opt_clean

[gate]
read_slang -DFORMAL -DERU_REDUCED gate/eru_pkg.sv gate/eru_ingress.sv --top eru_ingress
prep -top eru_ingress
memory_map
opt_clean

# The upper rail flag differs only where the clip level minus the offset is
# 63. It is compared through the corrected samples together with the other
# rail flag, the clip level and the offset captured beside it, because the
# flags are right only for the settings of their own cycle. Only ports and
# registers are matched.
[match eru_ingress]
nodefault
gold-nomatch raw_rail_above_r
gate-nomatch raw_rail_above_r
gold-nomatch raw_rail_below_r
gate-nomatch raw_rail_below_r
gold-nomatch raw_clip_r
gate-nomatch raw_clip_r
gold-nomatch raw_offset_r
gate-nomatch raw_offset_r
gold-match /[io]_.*/
gold-match /.*_r/

# Each vector is proved in one partition, not bit by bit, which keeps the
# job to 70 partitions.
[collect eru_ingress]
group o_samples
group o_level
group o_events
group o_clip_count
group o_flags
group samples_r
group first_word_r
group mean_part_r
group dev_part_r
group above_part_r
group flags_r

# Adder trees, such as the clip count, defeat the SAT solver in a partition
# of their own, so the solver gives up after a short time and leaves them to
# the AIG engine, which merges the identical structures first.
[strategy sat]
use sat
depth 5
timeout 10

[strategy sby]
use sby
depth 4
engine abc pdr
