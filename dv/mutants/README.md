# Mutants

`mutants.csv` lists deliberate test bugs. Each row is a one-line fault that
`run.py` applies to a copy of `rtl/` in the build folder, so the design itself
never carries a mutant and has no switch for one. The named test must catch
the fault.

| File | Use |
|---|---|
| `units.txt` | unit shares, testbench and default cases, and which units run in CI |
| `draw.py` | draws the lines with `shuf` and writes new rows (`--init`, `--add`, `--check`, `--remove`, `--list`) |
| `run.py` | builds and runs every selected mutant against its test (`make mutants`) |
| `prove.py` | runs the equivalence proofs in `proofs/` |
| `table.py` | table, unit list and line matching shared by the scripts |

The flow, the operators and the results are described in `doc/mutation.rst`.
