# tmk_regs with its plane stride indices and reset values named (gate) against
# the version that gave them by number (gold), at the shipping configuration.
# The read decode of the block registers becomes a ROM in proc, which no
# induction strategy takes, so it is mapped to logic.
[gold]
read_slang -DSYNTHESIS --ignore-assertions @GOLD@/rtl/tmk_pkg.sv @GOLD@/rtl/tmk_regs.sv --top tmk_regs
prep -top tmk_regs
memory_map

[gate]
read_slang -DSYNTHESIS --ignore-assertions @GATE@/rtl/tmk_pkg.sv @GATE@/rtl/tmk_regs.sv --top tmk_regs
prep -top tmk_regs
memory_map

# Every partition is one register stage between registers of the same name
[strategy induction]
use sat
depth 1
