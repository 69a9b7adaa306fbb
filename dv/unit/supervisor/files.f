+incdir+rtl
-f rtl/lib.f
rtl/ool_supervisor_seq.v
rtl/ool_supervisor_meta.v
rtl/ool_supervisor_branch.v
rtl/ool_supervisor_history.v
rtl/ool_supervisor.v
dv/checkers/ool_supervisor_checker.sv
dv/unit/supervisor/tb_supervisor.sv
