fakeram_512x8.sv
fakeram7_256x32.sv
