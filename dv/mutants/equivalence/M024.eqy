# Equivalence of mutant M024

# M024 against the product snoop engine. The extra pass of the send slot
# loop reads a grant bit past the end and ORs in slot_t'(SNOOP_MAX), which
# truncates to zero, so the slot number cannot change.

[gold]
read_slang -D SYNTHESIS -I @GOLD@/common --top sfl_mshr_snoop @GOLD@/sfl_pkg.sv @GOLD@/mshr/sfl_mshr_pkg.sv @GOLD@/common/sfl_oldest_pick.sv @GOLD@/mshr/sfl_mshr_snoop.sv
prep -top sfl_mshr_snoop
async2sync

[gate]
read_slang -D SYNTHESIS -I @GATE@/common --top sfl_mshr_snoop @GATE@/sfl_pkg.sv @GATE@/mshr/sfl_mshr_pkg.sv @GATE@/common/sfl_oldest_pick.sv @GATE@/mshr/sfl_mshr_snoop.sv
prep -top sfl_mshr_snoop
async2sync

[strategy simple]
use sat
depth 5
