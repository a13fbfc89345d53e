// rxcov tests
