`verilator_config
// Scheduling hints of the top-level testbench build (dv/top/ita_top_build.sh): variables that
// the simulator reports as circular combinational logic (UNOPTFLAT) because several
// assignments drive parts of one variable and read other parts of it (the editor's rotator
// stages and the edit record built field by field). Split into one variable per part, each
// part is ordered once per evaluation instead of being compared with its previous value and
// evaluated again until it settles. The RTL and its meaning are unchanged (a simulation hint; lint and synthesis do not
// read this file).
split_var -module "ita_edit_shift" -var "stage"
split_var -module "ita_edit_rec" -var "rec_new"
