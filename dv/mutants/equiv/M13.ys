# M13: the constant DBI_n of the build without DBI is read only while write
# DBI is enabled, which that build never allows. Proved with DBI_EN = 0,
# the only build that contains the line, at four write buffer entries and
# with WCRC_EN = 0 as in the shipped build without DBI. The mutated net
# itself differs, so it is not matched.
read_slang -I@ROOT@/rtl/common @ROOT@/rtl/datapath/scd_datapath_wr.v @ROOT@/rtl/common/scd_ram_1r1w.v @ROOT@/rtl/common/scd_secded_enc.v @ROOT@/rtl/common/scd_dbi.v @ROOT@/rtl/common/scd_wcrc.v --top scd_datapath_wr -G DBI_EN=0 -G WCRC_EN=0 -G WR_ENTRIES=4
hierarchy -top scd_datapath_wr
proc
flatten
memory
rename -hide w:dbi_n*
rename scd_datapath_wr gold
design -stash gold

read_slang -I@ROOT@/rtl/common @GATE@ @ROOT@/rtl/common/scd_ram_1r1w.v @ROOT@/rtl/common/scd_secded_enc.v @ROOT@/rtl/common/scd_dbi.v @ROOT@/rtl/common/scd_wcrc.v --top scd_datapath_wr -G DBI_EN=0 -G WCRC_EN=0 -G WR_ENTRIES=4
hierarchy -top scd_datapath_wr
proc
flatten
memory
rename -hide w:dbi_n*
rename scd_datapath_wr gate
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
