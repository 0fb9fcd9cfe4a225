dv/models/pd_macro_census.sv
dv/models/fakeram7.sv
dv/models/fakeregfile.sv
