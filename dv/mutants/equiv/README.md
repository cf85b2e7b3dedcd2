# Equivalence proofs for surviving mutants

A mutant of `dv/mutants/table.md` that survives its test is listed as equivalent only when eqy proves it so. Each row has
its own eqy script here. The gold design is the unchanged RTL and the gate design is a copy with the row applied in the
same way as `dv/mutants/run.py` does it. Both sides are reset for one cycle in Yosys (`sim -w`) so that every register
with a reset starts from its reset value, and the registers that the mutation can make differ are excluded from
matching. The partition that contains them is then proved with sby in prove mode using `abc pdr`, which is unbounded.
The depth of 20 in the scripts is used only by engines that need a bound and does not limit a pdr result.

## Running

```
export ICU_BUILD_DIR=$PWD/build
.venv/bin/python dv/mutants/equiv/prove.py 5 20
```

The runner copies `rtl/` to `$ICU_BUILD_DIR/equiv/rowNN/gold` and `gate`, applies the row to `gate`, runs eqy there with
two jobs, and keeps the log in `eqy.log`. A row passes only when eqy proves every partition. A partition that is not
proved, a script that is missing or a line of the table that no longer matches the RTL fails the run.

## Proofs

| row | script | level | unmatched nets | result |
|---|---|---|---|---|
| 5 | `row05_scheduler_corrected_count.eqy` | `icu_scheduler` alone, default parameters | `s2_corr_reg`, `s2_busy_reg`, `s2_finish` | see below |
| 20 | `row20_regs_enable_rise.eqy` | `icu_top` with `icu_regs` and `icu_job_queue` only | `halt_set`, `enable_clear` | see below |

Row 5 holds for the scheduler on its own. The stage-2 count may differ between gold and gate while `s2_busy_reg` is
low, and pdr finds the invariant that it is equal whenever `s2_busy_reg` is set.

Row 20 does not hold for `icu_regs` alone, because `halt_set` and `enable_clear` are independent inputs there. It is
proved inside `icu_top` as elaborated for the large build, with every other unit removed and its outputs turned into
free inputs. The proof therefore covers any behaviour of those units. Note that eqy splits this design into about 3,500
partitions and proves them one at a time, which takes more than an hour. Only six of them contain `enable_rise`, and
they can be proved on their own after `--setup-only`:

```
cd $ICU_BUILD_DIR/equiv/row20/work
for p in $(grep -l enable_rise partitions/*.il | xargs -n1 basename | sed 's/\.il$//'); do
  (cd strategies/$p/pdr && bash run.sh)
done
```

Every other partition is built from the same logic in gold and gate.
