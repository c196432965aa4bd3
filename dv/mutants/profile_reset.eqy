# =============================================================================
# profile_reset.eqy : row 83 against the unchanged profile store
# =============================================================================

# Run from the repository root after dv/mutants/run.py 83 has written the
# faulty copy: eqy -d build/eqy/row83 -f dv/mutants/profile_reset.eqy

[gold]
read_slang -DERU_REDUCED rtl/eru_pkg.sv rtl/eru_ram_model.sv rtl/eru_ram.sv rtl/eru_profile.sv --top eru_profile
prep -top eru_profile
memory_map
opt_clean

[gate]
read_slang -DERU_REDUCED rtl/eru_pkg.sv rtl/eru_ram_model.sv rtl/eru_ram.sv build/mutants/83/src/rtl/eru_profile.sv --top eru_profile
prep -top eru_profile
memory_map
opt_clean

# The count and the busy flag are compared together, through the outputs
# they drive, because the count is read only while the flag is set.
[match eru_profile]
gold-nomatch host_count_r
gate-nomatch host_count_r
gold-nomatch host_busy_r
gate-nomatch host_busy_r

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine abc pdr
