# Arroyo-PMU

Power, clock and reset management subsystem IP for phone application processors, in
SystemVerilog.

Test command: `make lint test elab`

(Features, configurations, measured results and known issues: see below once filled.)
