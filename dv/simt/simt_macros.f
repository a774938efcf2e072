+define+TTC_ASAP7_MACROS
dv/models/fakeregfile_32x46.sv
-f dv/simt/simt.f
