# M16: the loop runs one phase past the end, and that iteration writes
# outside both vectors, so the logic is unchanged.
read_slang -I@ROOT@/rtl/common @ROOT@/rtl/dfi/scd_dfi_wr.v @ROOT@/rtl/common/scd_ram_1r1w.v --top scd_dfi_wr 
hierarchy -top scd_dfi_wr
proc
flatten
memory

rename scd_dfi_wr gold
design -stash gold

read_slang -I@ROOT@/rtl/common @GATE@ @ROOT@/rtl/common/scd_ram_1r1w.v --top scd_dfi_wr 
hierarchy -top scd_dfi_wr
proc
flatten
memory

rename scd_dfi_wr gate
design -stash gate

# Both designs side by side, every output and register matched by name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
