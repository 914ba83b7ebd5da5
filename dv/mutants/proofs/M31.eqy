# Leave check_q unmatched and prove count_q, lock_q and avg_q together, because the extra
# check only runs on the all-ones average of the first closed cycle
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
gold-nomatch check_q
gate-nomatch check_q
gold-nomatch /avg_(whole|diff).*/
gate-nomatch /avg_(whole|diff).*/

[partition *]
merge /(avg_q|count_q|lock_q|lock_o)/

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
