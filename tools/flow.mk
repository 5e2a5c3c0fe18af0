# Team tools: simulator, synthesis, router and equivalence checker

SIM := poppy sim
SIM_FLAGS := --timescale 1ns/1ps

ELAB := gatesyn lint
ELAB_FLAGS := --rules chip --no-latches --blackbox ume_clock_gate

SYNTH := gatesyn
ROUTE := laypnr
EQUIV := eqcheck
SIM_ELAB := poppy elab --timescale 1ns/1ps
