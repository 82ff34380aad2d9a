# Mutant M001 against the arbiter as built, from reset, unbounded (make equiv)
[options]
mode prove
timeout 14400

[engines]
abc pdr

[script]
read_slang -D UM_FORMAL -F patch.f --top um_packer_patch_miter
prep -top um_packer_patch_miter
flatten
# Flit data is never written with anything but zeros here, so it starts at zero in both copies
zinit -all w:*data_q %ci1
opt_clean

[files]
patch.f
../rtl/um_pkg.sv
../rtl/packer/um_packer_pkg.sv
../rtl/lib/um_vote_reg.sv
../rtl/packer/um_packer_ingress.sv
../rtl/packer/um_packer_arbiter.sv
../rtl/packer/um_packer_flit_buffer.sv
../build/equiv/um_packer_arbiter_mutant.sv
um_packer_patch_miter.sv
