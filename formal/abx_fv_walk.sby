# Chain walker bounded progress
# The prove and age tasks run on the formal build (two queues, two contexts), the
# smallest size at which two contexts of two queues contend for the read port,
# the row counter and the failure report, and neither has a depth limit. The
# prove task proves the phase bounds and their invariants by PDR. The age task
# proves the whole-walk bound by k-induction at depth 2, assuming the phase
# bounds and invariants that the prove task proves, so a pass of age counts only
# together with a pass of prove. The age_cover task reaches a failed walk older
# than 30 cycles under the same assumptions. The bmc task checks the small build
# (four queues, eight contexts) to depth 16 from reset, and the cover task
# reaches a ready walk there. make formal runs prove and age. The prove task
# closes in about three minutes alone. Its limit is 40 minutes, because in CI it
# shares the cores with every other target.
[tasks]
prove
age: age_build
age_cover: age_build
bmc
cover

[options]
prove: mode prove
prove: timeout 2400
age: mode prove
age: depth 2
age: timeout 900
age_cover: mode cover
age_cover: depth 40
bmc: mode bmc
bmc: depth 16
bmc: timeout 900
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
age_build: smtbmc yices
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
prove: read_slang --no-proc -D ABX_BUILD_FV -D SYNTHESIS -D FORMAL --top abx_fv_walk abx_cfg_pkg.sv abx_pkg.sv abx_prio_enc.sv abx_rr_arb.sv abx_ring_cmd_check.sv abx_ring_walk.sv abx_ring_rows.sv abx_fv_pkg.sv abx_fv_walk.sv
age_build: read_slang --no-proc -D ABX_BUILD_FV -D ABX_FV_WALK_AGE -D SYNTHESIS -D FORMAL --top abx_fv_walk abx_cfg_pkg.sv abx_pkg.sv abx_prio_enc.sv abx_rr_arb.sv abx_ring_cmd_check.sv abx_ring_walk.sv abx_ring_rows.sv abx_fv_pkg.sv abx_fv_walk.sv
bmc: read_slang --no-proc -D ABX_BUILD_SMALL -D SYNTHESIS -D FORMAL --top abx_fv_walk abx_cfg_pkg.sv abx_pkg.sv abx_prio_enc.sv abx_rr_arb.sv abx_ring_cmd_check.sv abx_ring_walk.sv abx_ring_rows.sv abx_fv_pkg.sv abx_fv_walk.sv
cover: read_slang --no-proc -D ABX_BUILD_SMALL -D SYNTHESIS -D FORMAL --top abx_fv_walk abx_cfg_pkg.sv abx_pkg.sv abx_prio_enc.sv abx_rr_arb.sv abx_ring_cmd_check.sv abx_ring_walk.sv abx_ring_rows.sv abx_fv_pkg.sv abx_fv_walk.sv
proc -norom
prep -top abx_fv_walk

[files]
rtl/pkg/abx_cfg_pkg.sv
rtl/pkg/abx_pkg.sv
rtl/lib/abx_prio_enc.sv
rtl/lib/abx_rr_arb.sv
rtl/ring/abx_ring_cmd_check.sv
rtl/ring/abx_ring_walk.sv
rtl/ring/abx_ring_rows.sv
formal/abx_fv_pkg.sv
formal/abx_fv_walk.sv
