[tasks]
prove

[options]
prove: mode prove
prove: depth 4
multiclock off

[engines]
smtbmc yices

[script]
# Leave SYNTHESIS undefined, so that the ring RAM keeps its simulation model instead of a macro
read_slang -D FORMAL -U SYNTHESIS -I . plk_chz_ring.v plk_ram_sp.v plk_ram_1r1w.v plk_fv_ring.sv --top plk_fv_ring
hierarchy -top plk_fv_ring
proc
setundef -zero
prep -top plk_fv_ring

[files]
../../rtl/include/plk_params.vh
../../rtl/include/plk_defs.vh
../../rtl/plk_chz_ring.v
../../rtl/common/plk_ram_sp.v
../../rtl/common/plk_ram_1r1w.v
plk_fv_ring.sv
