# The mutated loop writes one stage past the end of sym_pipe_q, which elaboration drops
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

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
