# =============================================================================
# aq_xf_address.sby  Bank-conflict proofs of aq_xf_address
# =============================================================================

[tasks]
nb25_first         nb25_first_build prove
nb25_last          nb25_last_build prove
nb25_p8            nb25_p8_build prove
nb125_first        nb125_first_build prove
nb125_mid          nb125_mid_build prove
nb125_last         nb125_last_build prove
nb125_p8           nb125_p8_build prove
wb25_first         wb25_first_build prove
wb25_last          wb25_last_build prove
wb25_p16           wb25_p16_build prove
wb25_p2            wb25_p2_build prove
nb25_first_cover   nb25_first_build cover
nb25_last_cover    nb25_last_build cover
nb25_p8_cover      nb25_p8_build cover
nb125_first_cover  nb125_first_build cover
nb125_mid_cover    nb125_mid_build cover
nb125_last_cover   nb125_last_build cover
nb125_p8_cover     nb125_p8_build cover
wb25_first_cover   wb25_first_build cover
wb25_last_cover    wb25_last_build cover
wb25_p16_cover     wb25_p16_build cover
wb25_p2_cover      wb25_p2_build cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 64

[engines]
smtbmc yices

[script]
nb25_first_build:   read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=8 -G R5_DIGITS=2 -G KIND=0 -G DIGIT=1
nb25_last_build:    read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=8 -G R5_DIGITS=2 -G KIND=2 -G DIGIT=0
nb25_p8_build:      read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=8 -G R5_DIGITS=2 -G KIND=3 -G DIGIT=0
nb125_first_build:  read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=8 -G R5_DIGITS=3 -G KIND=0 -G DIGIT=2
nb125_mid_build:    read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=8 -G R5_DIGITS=3 -G KIND=1 -G DIGIT=1
nb125_last_build:   read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=8 -G R5_DIGITS=3 -G KIND=2 -G DIGIT=0
nb125_p8_build:     read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=8 -G R5_DIGITS=3 -G KIND=3 -G DIGIT=0
wb25_first_build:   read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=32 -G R5_DIGITS=2 -G KIND=0 -G DIGIT=1
wb25_last_build:    read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=32 -G R5_DIGITS=2 -G KIND=2 -G DIGIT=0
wb25_p16_build:     read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=32 -G R5_DIGITS=2 -G KIND=4 -G DIGIT=0
wb25_p2_build:      read_slang aq_pkg.sv aq_xf_pass_pkg.sv aq_xf_walk.sv aq_xf_locate.sv aq_xf_address.sv aq_xf_address_prove.sv --top aq_xf_address_prove -G N1=32 -G R5_DIGITS=2 -G KIND=5 -G DIGIT=0
prep -top aq_xf_address_prove

[files]
../../../rtl/pkg/aq_pkg.sv
../../../rtl/transform/aq_xf_pass_pkg.sv
../../../rtl/transform/aq_xf_walk.sv
../../../rtl/transform/aq_xf_locate.sv
../../../rtl/transform/aq_xf_address.sv
aq_xf_address_prove.sv
