# Elaborate the whole design as synthesis does and fail on latches, loops and bad drivers

# Latches. The Yosys front end turns a latch in always_comb into a feedback
# loop, which check reports only as a loop, so we let slang name it first.
exec slang --quiet -Wnone -Werror=inferred-latch -D SYNTHESIS -f rtl/mvu_top.f --top mvu_top

# Same front end as the flow, hierarchy kept so every module is checked once
yosys read_slang -D SYNTHESIS --keep-hierarchy -f rtl/mvu_top.f --top mvu_top
yosys hierarchy -check -top mvu_top

# Undriven bits. read_slang drives every bit that no statement assigns (a
# vector slice, a struct field, a register field set only by its reset) from
# an x constant through a $buf, so check would count it as driven. We turn
# those constants into $anyseq cells, drop the ones nothing reads and fail
# naming the nets the rest feed. This runs on a copy of the design.
yosys design -save elaborated
yosys setundef -anyseq t:\$buf
yosys opt_clean
yosys select -assert-none t:\$anyseq %co1 w:* %i
yosys select -assert-none t:\$anyseq
yosys design -load elaborated

# Processes to netlists, then latches and drivers as written in the RTL
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
yosys check -assert

# The coarse passes of synthesis can still strip a driver, for example when
# memory_dff folds a register with an asynchronous reset into a RAM read port,
# so we run them and check again
yosys synth -top mvu_top -run coarse:fine
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
yosys check -assert

# Loops and drivers across module boundaries
yosys flatten
yosys opt_clean
yosys check -assert
yosys stat
