`verilator_config
// Testbench models are behavioural: they assign with blocking statements in
// clocked blocks, use loose widths, and leave some model outputs unread.
lint_off -rule BLKSEQ -file "*/dv/unit/cp/*"
lint_off -rule WIDTH -file "*/dv/unit/cp/*"
lint_off -rule UNUSED -file "*/dv/unit/cp/*"
lint_off -rule PINCONNECTEMPTY -file "*/dv/unit/cp/*"
lint_off -rule DECLFILENAME -file "*/dv/unit/cp/*"
lint_off -rule INITIALDLY -file "*/dv/unit/cp/*"
lint_off -rule MULTIDRIVEN -file "*/dv/unit/cp/*"
lint_off -rule SYNCASYNCNET -file "*/dv/unit/cp/*"
lint_off -rule CASEINCOMPLETE -file "*/dv/unit/cp/*"
lint_off -rule PROCASSINIT -file "*/dv/unit/cp/*"
