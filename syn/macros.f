syn/fakeregfile_64x64_stub.sv
