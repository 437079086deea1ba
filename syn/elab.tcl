# Elaborate the whole design as synthesis does and fail on latches, loops and bad drivers

# Latches. The Yosys front end turns a latch in always_comb into a feedback
# loop, which check reports only as a loop, so we let slang name it first.
exec slang --quiet -Wnone -Werror=inferred-latch -D SYNTHESIS -f rtl/mvu_top.f --top mvu_top

# Same front end as the flow. read_slang makes one module per instance, about
# 7,900 here, all but 200 of them levels of the recursive leading-zero counters.
yosys read_slang -D SYNTHESIS --keep-hierarchy -f rtl/mvu_top.f --top mvu_top
yosys hierarchy -check -top mvu_top

# Undriven bits. read_slang drives every bit that no statement assigns (a
# vector slice, a struct field, a register field set only by its reset) from
# an x constant through a $buf, so check would count it as driven. We turn
# those constants into $anyseq cells, drop the ones nothing reads and fail
# naming the nets the rest feed. This runs on a copy of the design, which
# design -pop then drops without copying the original back.
yosys design -push-copy
yosys setundef -anyseq t:\$buf
yosys opt_clean t:\$anyseq %m
yosys select -assert-none t:\$anyseq %co1 w:* %i
yosys select -assert-none t:\$anyseq
yosys design -pop

# Processes to netlists, then latches and drivers as written in the RTL
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
yosys check -assert

# The coarse passes of synthesis that decide which cell drives a net: opt
# merges and removes cells and folds enables and resets into flops, and
# memory_dff folds flops into RAM read ports. memory_dff once stripped a
# driver there, from a register with an asynchronous reset. We leave out fsm,
# wreduce, peepopt, alumacc and share, which rewrite logic inside a module,
# and the two extra rounds of opt that synth runs between them.
#
# memory_dff sets up a cell index of the whole design for every module it
# visits, so we give it only the modules with a RAM read port. Given all of
# them it took 512 s of a 19-minute run.
#
# The memory passes change only modules that hold a memory, and opt leaves
# every other module clean, so the memory passes and the opt_clean runs
# between them are given only those modules. memory_bmux2rom can turn a
# $bmux into a ROM anywhere, so the set is taken again after it.
yosys opt_expr
yosys opt_clean
yosys opt
yosys select -set memories t:\$mem* %m
yosys opt_mem @memories
yosys opt_mem_priority @memories
yosys opt_mem_feedback @memories
yosys memory_bmux2rom
yosys select -set memories t:\$mem* %m
yosys memory_dff t:\$memrd_v2 %m
yosys opt_clean @memories
yosys memory_share @memories
yosys opt_mem_widen @memories
yosys opt_clean @memories
yosys memory_collect @memories
yosys opt_clean @memories
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
yosys check -assert

# Loops and drivers across module boundaries, and input ports that no
# instance connects, which a module alone counts as driven
yosys flatten
yosys opt_clean
yosys check -assert
