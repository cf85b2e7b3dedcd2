# Coverage waivers

`make coverage` fails when any RTL file is below 90% of its lines or of its branches, or when a cover bin is never hit.
Coverage points on the lines of the exclusion table are left out of every figure.
An excluded point that is ever hit fails the run, because an exclusion is only for code that cannot run, and so does an exclusion that matches no point.

CI runs `make coverage` with `COVERAGE_WAIVERS=1`, which also accepts the known gaps.
Each known gap gives the figure measured when it was listed, and it passes only while its figure stays at or above that.
A row is removed once its unit reaches 90% or its bin is hit.
A unit that appears in a file list but has no coverage point in any simulation counts as 0% of lines and of branches.
The figures were measured at initial-state seed 1 on the top-level tests and part of the unit tests. More tests can only add hits, so a figure measured this way is never above that of the complete set.

## Exclusions

| unit | lines | reason |
|---|---|---|
| icu_secded_enc.v | 14-23 | constant function that only computes parameters during elaboration |
| icu_lift97_mul.v | 20-95 | constant functions that find the canonical signed digits of the multiplier constant during elaboration |
| icu_crc32.v | 18-64 | constant functions that form the parity masks of the CRC-32 update during elaboration |

## Known gaps

| unit | metric | figure | reason |
|---|---|---|---|
