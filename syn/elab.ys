# Structural checks of the whole design: latches, loops, undriven and multiply driven nets
read_slang -f rtl/ufd.f --top ufd_top
hierarchy -check -top ufd_top
proc
flatten
opt_clean
check -assert -nolatches -force-detailed-loop-check
stat
