# Both copies start from the state that one rst_n cycle gives, because a changed reset
# value is equivalent only over reachable states. Flops that sampled an input during that
# cycle start at zero in both copies.
[gold]
read_slang --top clb_apb_port rtl/clb_pkg.sv rtl/clb_sync.sv rtl/clb_access_requester.sv rtl/clb_apb_port.sv
prep -top clb_apb_port
sim -clock pclk -resetn rst_n -rstlen 1 -n 1 -zinit -w clb_apb_port
setundef -zero -init

[gate]
read_slang --top clb_apb_port rtl/clb_pkg.sv rtl/clb_sync.sv rtl/clb_access_requester.sv build/equivalence/m08/rtl/clb_apb_port.sv
prep -top clb_apb_port
sim -clock pclk -resetn rst_n -rstlen 1 -n 1 -zinit -w clb_apb_port
setundef -zero -init

# keep the timer and its enable inside one partition
[match clb_apb_port]
gold-nomatch cycle
gold-nomatch waiting

[strategy pdr]
use sby
xprop off
engine abc pdr
