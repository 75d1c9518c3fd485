# =============================================================================
# aq_store_sat.sby  Saturation bit proofs of aq_spectrum_store
# =============================================================================

[tasks]
nb25   nb_build
wb25   wb_build

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
nb_build: read_slang aq_pkg.sv aq_store_cmd_if.sv aq_xform_ctl_if.sv aq_lane_if.sv aq_ram_sp_free.sv aq_store_narrow.sv aq_mul.sv aq_store_cmul.sv aq_spectrum_store.sv aq_store_sat_prove.sv aq_store_sat_top.sv --top aq_store_sat_top -G WIDEBAND=0 -G R5_DIGITS=2
wb_build: read_slang aq_pkg.sv aq_store_cmd_if.sv aq_xform_ctl_if.sv aq_lane_if.sv aq_ram_sp_free.sv aq_store_narrow.sv aq_mul.sv aq_store_cmul.sv aq_spectrum_store.sv aq_store_sat_prove.sv aq_store_sat_top.sv --top aq_store_sat_top -G WIDEBAND=1 -G R5_DIGITS=2
prep -top aq_store_sat_top

[files]
../../../rtl/pkg/aq_pkg.sv
../../../rtl/if/aq_store_cmd_if.sv
../../../rtl/if/aq_xform_ctl_if.sv
../../../rtl/if/aq_lane_if.sv
../../../rtl/store/aq_store_narrow.sv
../../../rtl/common/aq_mul.sv
../../../rtl/store/aq_store_cmul.sv
../../../rtl/store/aq_spectrum_store.sv
aq_ram_sp_free.sv
aq_store_sat_prove.sv
aq_store_sat_top.sv
