+define+TTC_ASAP7_MACROS
dv/models/fakeram7_256x32.sv
-f dv/lsu/smem/smem.f
