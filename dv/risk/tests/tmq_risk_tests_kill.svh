// Risk gate kill tests
