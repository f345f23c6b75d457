+incdir+../../rtl
../../rtl/hf_pkg.sv
../models/hf_mem_backdoor_pkg.sv
../models/hf_fakeram_model.sv
../models/hf_fakeregfile_model.sv
../models/fakeram7_2048x39.sv
../models/fakeram7_256x256.sv
../models/fakeram7_256x34.sv
../models/fakeram7_256x32.sv
../models/fakeram7_128x64.sv
../models/fakeram7_64x256.sv
../models/fakeram7_64x28.sv
../models/fakeram7_64x25.sv
../models/fakeram7_64x21.sv
../models/fakeregfile_128x64.sv
../models/fakeregfile_64x64.sv
../models/fakeregfile_32x46.sv
