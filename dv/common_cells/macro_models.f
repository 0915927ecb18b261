dv/common_cells/macro_models/ita_sram_1p_model.sv
dv/common_cells/macro_models/ita_regfile_model.sv
dv/common_cells/macro_models/fakeram7_64x21.sv
dv/common_cells/macro_models/fakeram7_64x25.sv
dv/common_cells/macro_models/fakeram7_64x28.sv
dv/common_cells/macro_models/fakeram7_64x256.sv
dv/common_cells/macro_models/fakeram7_128x64.sv
dv/common_cells/macro_models/fakeram7_256x32.sv
dv/common_cells/macro_models/fakeram7_256x34.sv
dv/common_cells/macro_models/fakeram7_256x256.sv
dv/common_cells/macro_models/fakeram7_2048x39.sv
dv/common_cells/macro_models/fakeram_256x64.sv
dv/common_cells/macro_models/fakeram_256x128.sv
dv/common_cells/macro_models/fakeram_512x8.sv
dv/common_cells/macro_models/fakeram_64x20.sv
dv/common_cells/macro_models/fakeram_64x22.sv
dv/common_cells/macro_models/fakeram_32x46.sv
dv/common_cells/macro_models/fakeregfile_32x46.sv
dv/common_cells/macro_models/fakeregfile_64x64.sv
dv/common_cells/macro_models/fakeregfile_128x64.sv
dv/common_cells/macro_models/ICGx1_ASAP7_75t_R.sv
