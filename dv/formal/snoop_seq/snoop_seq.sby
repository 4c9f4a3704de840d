[tasks]
match
order
bound_induction
alone
pair
holdoff
cover

[options]
match: mode prove
match: depth 4
order: mode prove
order: depth 4
bound_induction: mode prove
bound_induction: depth 8
alone: mode prove
pair: mode prove
pair: depth 8
holdoff: mode prove
cover: mode cover
cover: depth 36
vcd_sim on

[engines]
match: smtbmc bitwuzla
order: smtbmc bitwuzla
bound_induction: smtbmc bitwuzla
alone: abc pdr
pair: smtbmc bitwuzla
holdoff: abc pdr
cover: smtbmc boolector

[script]
--pycode-begin--
# Connect the response hold-off of the sequencer when the RTL has it
with open("../../../rtl/mshr/sfl_mshr_snoop.sv") as rtl:
    holdoff = "response_holdoff_o" in rtl.read()
defines = ["-D FORMAL"]
if holdoff:
    defines.append("-D SNOOP_HOLDOFF")
if task == "match":
    defines.append("-D SNOOP_MATCH")
if task == "holdoff":
    defines.append("-D SNOOP_HOLDOFF_ONLY")
if task == "alone":
    defines.append("-G SNOOPS=1")
if task in ("match", "alone"):
    defines.append("-D SNOOP_ATOMIC_LIMIT")
if task == "pair":
    defines.append("-G SNOOPS=2")
if task == "order":
    defines.append("-D SNOOP_ORDER")
if task in ("order", "pair", "bound_induction"):
    defines.append("-D SNOOP_INVARIANTS")
if task in ("pair", "bound_induction"):
    defines.append("-D SNOOP_DEADLINE")
output("read_slang %s --top formal_snoop_seq sfl_pkg.sv sfl_oldest_pick.sv sfl_mshr_pkg.sv "
       "sfl_mshr_snoop.sv formal_snoop_seq.sv" % " ".join(defines))
--pycode-end--
prep -top formal_snoop_seq

[files]
../../../rtl/sfl_pkg.sv
../../../rtl/common/sfl_assert.svh
../../../rtl/common/sfl_oldest_pick.sv
../../../rtl/mshr/sfl_mshr_pkg.sv
../../../rtl/mshr/sfl_mshr_snoop.sv
formal_snoop_seq.sv
