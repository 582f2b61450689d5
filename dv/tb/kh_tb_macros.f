syn/models/fakeram7_64x256.sv
syn/models/fakeram7_256x256.sv
syn/models/fakeregfile_64x64.sv
-f dv/tb/kh_tb.f
