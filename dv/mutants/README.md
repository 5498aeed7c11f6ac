# Mutants

These are deliberate test bugs. Each row of `mutants.tsv` is a one-line fault in the RTL, drawn once by `draw.sh` (lines picked with `shuf` from a fixed seed per unit, half of them in control logic, the fault taken from a fixed operator list). `run.sh` applies each fault to a copy of the tree under `build/mutants/` and runs the test named in its row. The product RTL is never changed. A fault counts as killed only when the test builds and fails; a build error or a time-out is not a kill. Rows are only added by later draws; a row leaves the table only if it does not build or its line is gone. A survivor gets a new test, or is proved equivalent (the proof is named in `equivalent.tsv`; `equiv/` holds the SymbiYosys miter of the original and the mutated copy, built under `build/`), or is listed in `waivers.tsv` with the reason why it cannot be told apart at the interfaces, at most two. A miter compares every output of the two copies, a data output only where its valid bit is set, and also asserts the equalities of internal state that make the property inductive, so a k-induction or PDR result holds for every cycle. Where the solver does not close at full size, the miter's `.sby` builds a reduced size and says so. `make mutants` runs the whole table.
