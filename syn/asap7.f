syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
