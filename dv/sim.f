-Irtl
dv/models/fakeregfile_64x64.v
