read_slang -D SYNTHESIS --ignore-assertions --top awl_top -f rtl/awl.f
hierarchy -check -top awl_top

# UNDRIVEN NETS
# The frontend ties a net that nothing assigns to x through a buffer, which
# check does not report. Those x inputs are turned into $anyseq cells so that
# the assertion below lists the nets they drive.
setundef -anyseq t:$buf
select -list t:$anyseq %co:+[Y] %co:+[A] %co:+[Y] w:* %i
select -assert-none t:$anyseq

proc
flatten
opt_clean

# LATCHES
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_SR_*

# LOOPS AND MULTIPLY DRIVEN NETS
check -assert
