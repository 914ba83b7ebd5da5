# Leave header_f_q and neg_q unmatched and amend the amplitude and product registers
# into the partitions that read neg_q. The wrong decision after reset meets only zero
# products, which k-induction cannot show, so those partitions fall back to abc pdr.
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
gold-nomatch header_f_q
gate-nomatch header_f_q
gold-nomatch /(neg_q|neg_d|decided|term).*/
gate-nomatch /(neg_q|neg_d|decided|term).*/

[collect *]
join *

[partition *]
amend /(header_q|amp_q|next_prod_q|prod_q).*/ /(part_q|sum_pos_q|sum_neg_q).*/
amend /(header_q|small_q|small_f_q).*/ out_q

[strategy sby]
use sby
depth 6
engine smtbmc bitwuzla

[strategy pdr]
use sby
engine abc pdr
