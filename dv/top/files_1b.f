// One-branch build of the top-level testbench
+define+TB_BRANCHES=1
-f dv/top/files.f
