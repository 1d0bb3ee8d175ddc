syn/fakeregfile_128x64_stub.sv
