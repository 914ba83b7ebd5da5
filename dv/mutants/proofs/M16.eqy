[gold]
read_slang -DSYNTHESIS -I{gold}/rtl/common {gold_files} --top {module}
prep -top {module}
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -I{gate}/rtl/common {gate_files} --top {module}
prep -top {module}
memory_map
opt_clean

[match *]
nodefault
gold-match *_i
gold-match rst_ni
gold-match out_o

[strategy pdr]
use sby
engine abc pdr
