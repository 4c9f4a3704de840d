# Equivalence of mutant M027

# M027 against the product fill stage. install_error_q is read only while
# install_q is set, and every cycle that sets install_q also loads
# install_error_q, so its reset value is never seen. The two registers are
# left unmatched, and the install stage is proved in the partition of
# done_error_q, so that the induction sees them together.

[gold]
read_slang -D SYNTHESIS -I @GOLD@/common --top sfl_mshr_fill @GOLD@/sfl_pkg.sv @GOLD@/mshr/sfl_mshr_pkg.sv @GOLD@/mshr/sfl_mshr_fill.sv
prep -top sfl_mshr_fill
async2sync

[gate]
read_slang -D SYNTHESIS -I @GATE@/common --top sfl_mshr_fill @GATE@/sfl_pkg.sv @GATE@/mshr/sfl_mshr_pkg.sv @GATE@/mshr/sfl_mshr_fill.sv
prep -top sfl_mshr_fill
async2sync

[match sfl_mshr_fill]
gold-nomatch install_error_q
gold-nomatch install_q

[partition sfl_mshr_fill]
merge done_error_q install_stage_o

[strategy simple]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc yices
