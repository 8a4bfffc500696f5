read_rtlil gold.il
read_rtlil gate.il
miter -equiv -flatten gold gate miter
hierarchy -top miter

# x constants and undriven bits read as zero on both sides
setundef -undriven -zero
setundef -zero
opt -fast
techmap
opt -fast
async2sync
dffunmap

# Every flop starts at zero on both sides, so the proof holds from that state for every input
# sequence, resets included.
setundef -init -zero
aigmap
opt_clean
stat
write_aiger -zinit miter.aig
