// cov tests
