# Coverage waivers

`make coverage` fails when any RTL file is below 90% of its lines or of its branches, or when a cover bin is never hit.
Coverage points on the lines of the exclusion table are left out of every figure.

CI runs `make coverage` with `COVERAGE_WAIVERS=1`, which also accepts the known gaps.
Each known gap gives the figure measured when it was listed, and it passes only while its figure stays at or above that.
A row is removed once its unit reaches 90% or its bin is hit.

## Exclusions

| unit | lines | reason |
|---|---|---|
| icu_secded_enc.v | 13-37 | constant functions that only compute parameters during elaboration |
| icu_secded_dec.v | 15-28 | constant function that only computes parameters during elaboration |

## Known gaps

| unit | metric | figure | reason |
|---|---|---|---|
