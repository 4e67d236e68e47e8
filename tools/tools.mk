# simulator
# templates filled in by the test runner, $(1) is the list of c sources
sim_compile = poppy sim --lint-only +incdir+{filedir} -f {filelist} $(1) --top {top}
sim_run = poppy sim +incdir+{filedir} -f {filelist} $(1) --top {top} --seed {seed} {random_state} +test={test} {plusargs}
sim_random_state = --two-state=random:{seed} --two-state-module clb_top

# $(1) file list, $(2) top
sim_unit = poppy sim +incdir+$(dir $(1)) -f $(1) --top $(2) --seed 1 $(3)

# elaboration checks
# $(1) file list, $(2) top
elab_lint = gatesyn lint --top $(2) --rules chip --no-latches --blackbox clb_clock_gate -f $(1)

# the team's tools that the ci targets call
TEAM_TOOLS := poppy gatesyn
