// proto tests
