# M61: the check bit loop of the encoder runs once more, for j equal to
# HAMMING_BITS. That pass only drives a bit past the end of hamming, which
# the language ignores, so the gate is read with the out-of-range errors of
# slang turned off.
read_slang @ROOT@/rtl/common/scd_secded_enc.v --top scd_secded_enc
hierarchy -top scd_secded_enc
proc
rename scd_secded_enc gold
design -stash gold

read_slang -Wno-range-oob -Wno-index-oob @GATE@ --top scd_secded_enc
hierarchy -top scd_secded_enc
proc
rename scd_secded_enc gate
design -stash gate

# Both designs side by side, every output matched by name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
