// Risk gate state tests
